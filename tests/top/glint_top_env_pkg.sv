// glint_top_env_pkg: state shared by the pieces of the top-level bench of
// glint-solver (reference model, expected output flits, retire log, bench
// counts, error count) and the opcode classes of the bench's cycle model,
// taken from the specification's instruction table.
package glint_top_env_pkg;
  import glint_tb_pkg::*;

  localparam int unsigned CODE_BYTES = 256;
  // X holds the first instruction in cycle 2 after reset (specification,
  // "Reset release and first fetch").
  localparam int unsigned FIRST_EXEC_CYCLE = 2;
  localparam int unsigned MAX_PRINTED_ERRORS = 40;

  localparam bit [7:0] OPC_MOV_A_IMM = 8'h74;
  localparam bit [7:0] OPC_ADDC_A_IMM = 8'h34;
  localparam bit [7:0] OPC_SWAP_A = 8'hC4;
  localparam bit [7:0] OPC_CLR_C = 8'hC3;
  localparam bit [7:0] OPC_SETB_C = 8'hD3;
  localparam bit [7:0] OPC_SJMP = 8'h80;
  localparam bit [7:0] OPC_JZ = 8'h60;
  // Register forms: base opcode, Rn in the low three bits.
  localparam bit [7:0] OPC_MOV_RN_A = 8'hF8;
  localparam bit [7:0] OPC_MOV_A_RN = 8'hE8;
  localparam bit [7:0] OPC_ADDC_A_RN = 8'h38;
  localparam bit [7:0] OPC_ORL_A_RN = 8'h48;
  localparam bit [7:0] OPC_ANL_A_RN = 8'h58;
  localparam bit [7:0] OPC_XRL_A_RN = 8'h68;
  localparam bit [2:0] CHANNEL_RN = 3'd7;
  localparam int unsigned NUM_LEGAL_OPCODES = 55;

  typedef struct {
    int unsigned   cycle;        // cycle of the retire strobe
    int unsigned   stall_total;  // stall cycles since reset, up to this cycle
    glint_retire_t info;
  } retire_rec_t;

  glint_ref_model ref_model;
  bit [7:0] code_image[CODE_BYTES];

  // Model pushes whose flits have not yet been seen on out_valid_o, in order.
  bit [7:0] expected_q[$];
  // Every flit the scoreboard matched since the start of the test.
  bit [7:0] matched_q[$];

  // Retire log, filled while log_enable is set; cleared by the tests only.
  bit log_enable;
  retire_rec_t retire_log[$];
  // Per-cycle code-bus log (index = cycle since reset), while addr_log_enable.
  bit addr_log_enable;
  bit [14:0] addr_log[int unsigned];
  bit psen_n_log[int unsigned];

  // Bench counts published by the retire monitor after every clock edge.
  // cur_cycle is the number of the cycle now running (0 = the first cycle
  // that ends with rst_ni high).
  int unsigned cur_cycle;
  int unsigned inputs_pending;  // input buffer occupancy the model expects
  int unsigned sender_credits;  // credits the sender holds
  int unsigned out_credits;  // credits the DUT holds
  int unsigned stall_total;  // stall cycles since reset
  int unsigned num_retired;  // since the start of the test
  int unsigned num_pushed;  // model pushes since the start of the test
  int unsigned num_popped;  // model pops since the start of the test
  // Model pushes whose flits a reset cut off (the push retired, rst_ni fell
  // before the flit's cycle ended), since the start of the test.
  int unsigned pushes_cut_by_reset;
  int unsigned last_push_cycle;  // cycle of the latest push since reset
  int unsigned retire_count_at[CODE_BYTES];  // retires per opcode address
  // Falling edges of rst_ni seen since time 0. Before the first one the
  // DUT's flops hold their random initial state, so no reset value is checked.
  int unsigned reset_edge_count;
  bit trip_seen;  // fail_safe_o has risen since reset
  int unsigned trip_cycle;  // its trip cycle (fail_safe_o rises one later)

  // Occurrence counts of the bench's events, keyed by cover point name.
  int unsigned event_count[string];

  int unsigned num_errors;

  function automatic void report_error(input string msg);
    num_errors++;
    if (num_errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR: [cycle %0d, t=%0t] %s", cur_cycle, $time, msg);
    end
  endfunction

  function automatic void count_event(input string name);
    if (event_count.exists(name)) begin
      event_count[name]++;
    end else begin
      event_count[name] = 1;
    end
  endfunction

  function automatic int unsigned events_of(input string name);
    return event_count.exists(name) ? event_count[name] : 0;
  endfunction

  // Opcode classes, from the specification's instruction table.
  function automatic bit is_rn_form(input bit [7:0] opcode, input bit [7:0] base);
    return (opcode & 8'hF8) == base;
  endfunction

  function automatic bit op_legal(input bit [7:0] opcode);
    return opcode == OPC_MOV_A_IMM || opcode == OPC_ADDC_A_IMM || opcode == OPC_SWAP_A
        || opcode == OPC_CLR_C || opcode == OPC_SETB_C || opcode == OPC_SJMP || opcode == OPC_JZ
        || is_rn_form(opcode, OPC_MOV_RN_A) || is_rn_form(opcode, OPC_MOV_A_RN) ||
        is_rn_form(opcode, OPC_ADDC_A_RN) || is_rn_form(opcode, OPC_ORL_A_RN) ||
        is_rn_form(opcode, OPC_ANL_A_RN) || is_rn_form(opcode, OPC_XRL_A_RN);
  endfunction

  function automatic int unsigned op_bytes(input bit [7:0] opcode);
    return (opcode == OPC_MOV_A_IMM || opcode == OPC_ADDC_A_IMM || opcode == OPC_SJMP
            || opcode == OPC_JZ) ? 2 : 1;
  endfunction

  // Reads R7, so pops the input buffer.
  function automatic bit op_pops(input bit [7:0] opcode);
    bit reads_rn;
    reads_rn = is_rn_form(opcode, OPC_MOV_A_RN) || is_rn_form(opcode, OPC_ADDC_A_RN) ||
        is_rn_form(opcode, OPC_ORL_A_RN) || is_rn_form(opcode, OPC_ANL_A_RN) ||
        is_rn_form(opcode, OPC_XRL_A_RN);
    return reads_rn && opcode[2:0] == CHANNEL_RN;
  endfunction

  // MOV R7,A: pushes an output flit.
  function automatic bit op_pushes(input bit [7:0] opcode);
    return opcode == (OPC_MOV_RN_A | 8'(CHANNEL_RN));
  endfunction

  function automatic bit op_is_addc(input bit [7:0] opcode);
    return opcode == OPC_ADDC_A_IMM || is_rn_form(opcode, OPC_ADDC_A_RN);
  endfunction

  // A new program for the code store copy and the model; the bench loads
  // the same image into the code-store model.
  function automatic void load_program(input glint_program prog);
    code_image = prog.image;
    ref_model.load(prog);
  endfunction

  // Clears what a test accumulates; the monitor clears its own counts on reset.
  function automatic void clear_logs();
    retire_log.delete();
    addr_log.delete();
    psen_n_log.delete();
  endfunction

endpackage
