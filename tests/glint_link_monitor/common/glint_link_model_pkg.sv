// glint_link_model_pkg: a cycle model of the credit-channel link monitor and
// its APB3 slave port, written from their specifications and sharing nothing
// with the RTL or glint_link_pkg. Each step takes the inputs of one cycle and
// gives that cycle's cause strobes; the state then is that of the next cycle.
package glint_link_model_pkg;

  localparam int unsigned LM_NUM_CHECKS = 5;
  // the check's bit in FLAGS, MASK and the kind set; also its kind code
  localparam int unsigned LM_NO_CREDIT = 0;
  localparam int unsigned LM_OVERFLOW = 1;
  localparam int unsigned LM_SEQUENCE = 2;
  localparam int unsigned LM_FLIT_TIMEOUT = 3;
  localparam int unsigned LM_CREDIT_TIMEOUT = 4;

  // Register map: byte offsets.
  localparam bit [7:0] LM_REG_ID = 8'h00;
  localparam bit [7:0] LM_REG_CONFIG = 8'h04;
  localparam bit [7:0] LM_REG_FLAGS = 8'h08;
  localparam bit [7:0] LM_REG_MASK = 8'h0C;
  localparam bit [7:0] LM_REG_CLEAR = 8'h10;
  localparam bit [7:0] LM_REG_CREDIT_MODEL = 8'h14;
  localparam bit [7:0] LM_REG_FLIT_COUNT = 8'h18;
  localparam bit [7:0] LM_REG_FRAME_COUNT = 8'h1C;
  localparam bit [7:0] LM_REG_CREDIT_COUNT = 8'h20;
  localparam bit [7:0] LM_REG_ERR_NO_CREDIT = 8'h24;
  localparam bit [7:0] LM_REG_ERR_OVERFLOW = 8'h28;
  localparam bit [7:0] LM_REG_ERR_SEQUENCE = 8'h2C;
  localparam bit [7:0] LM_REG_ERR_FLIT_TIMEOUT = 8'h30;
  localparam bit [7:0] LM_REG_ERR_CREDIT_TIMEOUT = 8'h34;
  localparam bit [7:0] LM_REG_CAPTURE_INFO = 8'h38;
  localparam bit [7:0] LM_REG_CAPTURE_CYCLE = 8'h3C;
  localparam bit [7:0] LM_REG_CAPTURE_FLIT = 8'h40;
  localparam bit [7:0] LM_REG_CYCLE = 8'h44;
  localparam int unsigned LM_NUM_REGS = 18;
  localparam bit [7:0] LM_LAST_REG = LM_REG_CYCLE;

  localparam bit [31:0] LM_ID_VALUE = 32'h4C4D_0100;
  localparam bit [4:0] LM_MASK_RESET = 5'h1F;
  localparam bit [15:0] LM_COUNT_MAX = 16'hFFFF;
  localparam int unsigned LM_CLEAR_COUNTERS = 0;
  localparam int unsigned LM_CLEAR_CAPTURE = 1;

  // The inputs of one cycle, as sampled at the edge that ends it.
  typedef struct {
    bit        valid;
    bit [7:0]  data;
    bit        credit;
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [7:0]  paddr;
    bit [31:0] pwdata;
  } lm_inputs_t;

  // What a step saw in its cycle, for the benches' cover points and checks.
  typedef struct {
    bit [4:0] causes;
    bit       taken;
    bit       returned;
    bit       header;
    bit       setup;
    bit       apb_error;
    bit       misaligned;
    bit       unmapped;
    bit       write_ro;
    bit [4:0] flags_w1c;
    bit       clear_counters;
    bit       clear_capture;
    bit       mask_write;
    // a flit in the cycle that would have been the FLIT_TIMEOUT_CYCLES-th
    // idle cycle with credit
    bit       flit_one_short;
    // a credit for the oldest flit in the last cycle it is in time
    bit       credit_at_deadline;
    // a credit timeout of a flit that is not the oldest outstanding one
    bit       timeout_behind;
    // a counted event found its counter at FFFFh
    bit       saturated_event;
    // alarm_o falls in the next cycle
    bit       alarm_falls;
    // a flag cleared by W1C falls in the next cycle (no cause in the cycle)
    bit       flag_falls;
  } lm_step_t;

  function automatic string lm_kind_name(input int unsigned kind);
    case (kind)
      LM_NO_CREDIT: return "NO_CREDIT";
      LM_OVERFLOW: return "CREDIT_OVERFLOW";
      LM_SEQUENCE: return "SEQUENCE";
      LM_FLIT_TIMEOUT: return "FLIT_TIMEOUT";
      LM_CREDIT_TIMEOUT: return "CREDIT_TIMEOUT";
      default: return "none";
    endcase
  endfunction

  function automatic string lm_reg_name(input bit [7:0] offset);
    case (offset)
      LM_REG_ID: return "ID";
      LM_REG_CONFIG: return "CONFIG";
      LM_REG_FLAGS: return "FLAGS";
      LM_REG_MASK: return "MASK";
      LM_REG_CLEAR: return "CLEAR";
      LM_REG_CREDIT_MODEL: return "CREDIT_MODEL";
      LM_REG_FLIT_COUNT: return "FLIT_COUNT";
      LM_REG_FRAME_COUNT: return "FRAME_COUNT";
      LM_REG_CREDIT_COUNT: return "CREDIT_COUNT";
      LM_REG_ERR_NO_CREDIT: return "ERR_NO_CREDIT";
      LM_REG_ERR_OVERFLOW: return "ERR_OVERFLOW";
      LM_REG_ERR_SEQUENCE: return "ERR_SEQUENCE";
      LM_REG_ERR_FLIT_TIMEOUT: return "ERR_FLIT_TIMEOUT";
      LM_REG_ERR_CREDIT_TIMEOUT: return "ERR_CREDIT_TIMEOUT";
      LM_REG_CAPTURE_INFO: return "CAPTURE_INFO";
      LM_REG_CAPTURE_CYCLE: return "CAPTURE_CYCLE";
      LM_REG_CAPTURE_FLIT: return "CAPTURE_FLIT";
      LM_REG_CYCLE: return "CYCLE";
      default: return $sformatf("offset %02h", offset);
    endcase
  endfunction

  // The offset of the error counter of a check.
  function automatic bit [7:0] lm_error_reg(input int unsigned kind);
    return LM_REG_ERR_NO_CREDIT + 8'(4 * kind);
  endfunction

  // The lowest set bit of a non-empty kind set.
  function automatic int unsigned lm_lowest(input bit [4:0] kind_set);
    for (int unsigned bit_index = 0; bit_index < LM_NUM_CHECKS; bit_index++) begin
      if (kind_set[bit_index]) return bit_index;
    end
    return LM_NUM_CHECKS;
  endfunction

  function automatic bit [31:0] lm_capture_info(input bit valid, input bit [4:0] kind_set,
                                                input bit [7:0] data);
    if (!valid) return 32'h0;
    return {1'b1, 10'h0, kind_set, 5'h0, 3'(lm_lowest(kind_set)), data};
  endfunction

  // The class belongs with its package, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */

  class glint_link_model;
    // parameters of the monitor
    int unsigned credits;
    int unsigned frame_flits;
    int unsigned seq_bits;
    int unsigned flit_timeout;
    int unsigned credit_timeout;

    // channel state: H, the outstanding flits' send cycles (oldest first)
    // and whether each has timed out already
    int unsigned held;
    longint unsigned stamp_q[$];
    bit timed_out_q[$];
    // the cycle now running, from the reset release
    longint unsigned cycle;
    int unsigned position;
    bit header_seen;
    bit [7:0] expected_seq;
    // idle-with-credit cycles of the stretch so far
    longint unsigned idle_run;

    // counters and capture
    bit [15:0] flit_count;
    bit [15:0] frame_count;
    bit [15:0] credit_count;
    bit [15:0] error_count[LM_NUM_CHECKS];
    bit [15:0] flit_number;
    bit capture_valid;
    bit [4:0] capture_set;
    bit [7:0] capture_byte;
    bit [31:0] capture_cycle;
    bit [15:0] capture_flit;

    // register file and ports
    bit [4:0] flags;
    bit [4:0] mask;
    bit alarm;
    // Read by the harness through the object handle, which Verilator's
    // usage tracking does not follow.
    /* verilator lint_off UNUSEDSIGNAL */
    bit pready;
    bit pslverr;
    bit [31:0] prdata;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(int unsigned credits_p, int unsigned frame_flits_p, int unsigned seq_bits_p,
                 int unsigned flit_timeout_p, int unsigned credit_timeout_p);
      credits = credits_p;
      frame_flits = frame_flits_p;
      seq_bits = seq_bits_p;
      flit_timeout = flit_timeout_p;
      credit_timeout = credit_timeout_p;
      reset();
    endfunction

    // The reset table of the specification, section "Reset".
    function void reset();
      held = credits;
      stamp_q.delete();
      timed_out_q.delete();
      cycle = 0;
      position = 0;
      header_seen = 1'b0;
      expected_seq = 8'h00;
      idle_run = 0;
      flit_count = '0;
      frame_count = '0;
      credit_count = '0;
      foreach (error_count[kind]) error_count[kind] = '0;
      flit_number = '0;
      capture_valid = 1'b0;
      capture_set = '0;
      capture_byte = '0;
      capture_cycle = '0;
      capture_flit = '0;
      flags = '0;
      mask = LM_MASK_RESET;
      alarm = 1'b0;
      pready = 1'b0;
      pslverr = 1'b0;
      prdata = '0;
    endfunction

    function bit [7:0] seq_mask();
      return 8'((32'h1 << seq_bits) - 1);
    endfunction

    function int unsigned outstanding();
      return credits - held;
    endfunction

    // A register's value in the current cycle; 0 for an unmapped word.
    function bit [31:0] read_reg(bit [7:0] offset);
      case (offset)
        LM_REG_ID: return LM_ID_VALUE;
        LM_REG_CONFIG: return {9'h0, 7'(frame_flits), 4'h0, 4'(seq_bits), 3'h0, 5'(credits)};
        LM_REG_FLAGS: return {27'h0, flags};
        LM_REG_MASK: return {27'h0, mask};
        LM_REG_CLEAR: return 32'h0;
        LM_REG_CREDIT_MODEL: return {19'h0, 5'(outstanding()), 3'h0, 5'(held)};
        LM_REG_FLIT_COUNT: return {16'h0, flit_count};
        LM_REG_FRAME_COUNT: return {16'h0, frame_count};
        LM_REG_CREDIT_COUNT: return {16'h0, credit_count};
        LM_REG_ERR_NO_CREDIT: return {16'h0, error_count[LM_NO_CREDIT]};
        LM_REG_ERR_OVERFLOW: return {16'h0, error_count[LM_OVERFLOW]};
        LM_REG_ERR_SEQUENCE: return {16'h0, error_count[LM_SEQUENCE]};
        LM_REG_ERR_FLIT_TIMEOUT: return {16'h0, error_count[LM_FLIT_TIMEOUT]};
        LM_REG_ERR_CREDIT_TIMEOUT: return {16'h0, error_count[LM_CREDIT_TIMEOUT]};
        LM_REG_CAPTURE_INFO: return lm_capture_info(capture_valid, capture_set, capture_byte);
        LM_REG_CAPTURE_CYCLE: return capture_cycle;
        LM_REG_CAPTURE_FLIT: return {16'h0, capture_flit};
        LM_REG_CYCLE: return cycle[31:0];
        default: return 32'h0;
      endcase
    endfunction

    static function bit mapped(bit [7:0] offset);
      return offset[1:0] == 2'b00 && offset <= LM_LAST_REG;
    endfunction

    static function bit writable(bit [7:0] offset);
      return offset == LM_REG_FLAGS || offset == LM_REG_MASK || offset == LM_REG_CLEAR;
    endfunction

    local static function bit [15:0] count_up(bit [15:0] count, bit event_now, bit clear);
      if (clear) return {15'h0, event_now};
      if (event_now && count != LM_COUNT_MAX) return count + 16'h1;
      return count;
    endfunction

    // One cycle: the strobes of the cycle from its inputs and the state, then
    // the state of the next cycle.
    function lm_step_t step(lm_inputs_t in);
      lm_step_t seen;
      bit idle;
      bit [4:0] next_flags;
      bit [4:0] next_mask;
      bit read_ok;
      bit [31:0] read_value;
      bit [7:0] received_seq;

      seen = '{default: '0};
      // Checks, section "Checks"
      seen.taken = in.valid && held > 0;
      seen.returned = in.credit && held < credits;
      seen.causes[LM_NO_CREDIT] = in.valid && held == 0;
      seen.causes[LM_OVERFLOW] = in.credit && held == credits;
      seen.header = in.valid && position == 0;
      received_seq = in.data & seq_mask();
      seen.causes[LM_SEQUENCE] = seen.header && header_seen && received_seq != expected_seq;
      idle = held > 0 && !in.valid;
      seen.causes[LM_FLIT_TIMEOUT] = idle && idle_run + 1 == longint'(flit_timeout);
      seen.flit_one_short = in.valid && held > 0 && idle_run + 1 == longint'(flit_timeout);
      foreach (stamp_q[i]) begin
        if (!timed_out_q[i] && stamp_q[i] + longint'(credit_timeout) == cycle) begin
          if (i == 0 && seen.returned) begin
            seen.credit_at_deadline = 1'b1;
          end else begin
            seen.causes[LM_CREDIT_TIMEOUT] = 1'b1;
            timed_out_q[i] = 1'b1;
            if (i != 0) seen.timeout_behind = 1'b1;
          end
        end
      end

      // APB, glint_apb_slave "Transfer": the register file acts at the end
      // of the setup cycle, on the values of the setup cycle.
      seen.setup = in.psel && !in.penable;
      read_value = 32'h0;
      read_ok = 1'b0;
      if (seen.setup) begin
        seen.misaligned = in.paddr[1:0] != 2'b00;
        seen.unmapped   = !seen.misaligned && !mapped(in.paddr);
        seen.write_ro   = !seen.misaligned && !seen.unmapped && in.pwrite && !writable(in.paddr);
        seen.apb_error  = seen.misaligned || seen.unmapped || seen.write_ro;
        if (!seen.apb_error && in.pwrite) begin
          if (in.paddr == LM_REG_FLAGS) seen.flags_w1c = in.pwdata[4:0];
          if (in.paddr == LM_REG_MASK) seen.mask_write = 1'b1;
          if (in.paddr == LM_REG_CLEAR) begin
            seen.clear_counters = in.pwdata[LM_CLEAR_COUNTERS];
            seen.clear_capture  = in.pwdata[LM_CLEAR_CAPTURE];
          end
        end
        read_ok = !seen.apb_error && !in.pwrite;
        if (read_ok) read_value = read_reg(in.paddr);
      end

      seen.saturated_event =
          (in.valid && flit_count == LM_COUNT_MAX) ||
          (seen.header && frame_count == LM_COUNT_MAX) ||
          (in.credit && credit_count == LM_COUNT_MAX);
      foreach (error_count[kind]) begin
        if (seen.causes[kind] && error_count[kind] == LM_COUNT_MAX) seen.saturated_event = 1'b1;
      end

      // Counters and capture; a new event wins over a clear of its cycle.
      flit_count   = count_up(flit_count, in.valid, seen.clear_counters);
      frame_count  = count_up(frame_count, seen.header, seen.clear_counters);
      credit_count = count_up(credit_count, in.credit, seen.clear_counters);
      foreach (error_count[kind]) begin
        error_count[kind] = count_up(error_count[kind], seen.causes[kind], seen.clear_counters);
      end
      if (seen.causes != '0 && (!capture_valid || seen.clear_capture)) begin
        capture_valid = 1'b1;
        capture_set   = seen.causes;
        capture_byte  = in.valid ? in.data : 8'h00;
        capture_cycle = cycle[31:0];
        capture_flit  = flit_number;
      end else if (seen.clear_capture) begin
        capture_valid = 1'b0;
        capture_set   = '0;
        capture_byte  = '0;
        capture_cycle = '0;
        capture_flit  = '0;
      end
      if (in.valid) flit_number = flit_number + 16'h1;

      next_flags = (flags & ~seen.flags_w1c) | seen.causes;
      seen.flag_falls = (flags & ~next_flags) != '0;
      next_mask = seen.mask_write ? in.pwdata[4:0] : mask;
      seen.alarm_falls = alarm && (next_flags & next_mask) == '0;
      flags = next_flags;
      mask = next_mask;
      alarm = (next_flags & next_mask) != '0;

      // The adapter's output flops.
      pready = seen.setup;
      pslverr = seen.setup && seen.apb_error;
      if (seen.setup) prdata = read_ok ? read_value : 32'h0;

      // The channel state of the next cycle.
      if (seen.returned) begin
        void'(stamp_q.pop_front());
        void'(timed_out_q.pop_front());
      end
      if (seen.taken) begin
        stamp_q.push_back(cycle);
        timed_out_q.push_back(1'b0);
      end
      held = held - int'(seen.taken) + int'(seen.returned);
      if (in.valid) position = (position + 1) % frame_flits;
      if (seen.header) begin
        expected_seq = (received_seq + 8'h1) & seq_mask();
        header_seen  = 1'b1;
      end
      idle_run = idle ? idle_run + 1 : 0;
      cycle++;
      return seen;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
