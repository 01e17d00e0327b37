// glint_retire_monitor: bound into glint_solver on the specification's
// observation nets. Steps the reference model on every retire, keeps a cycle
// model of the X stage, the credit counts and the watchdog, and checks PC,
// ACC, C, Z, stall, retire timing, pops, pushes and the fail-safe trip.
module glint_retire_monitor
  import glint_tb_pkg::*;
  import glint_top_env_pkg::*;
#(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          retire_i,
    input logic                   [ 7:0] retire_pc_i,
    input logic                          stall_i,
    input logic                   [ 7:0] acc_i,
    input logic                          carry_i,
    input logic                          zero_i,
    input glint_pkg::trip_cause_e        trip_cause_i,
    input logic                   [14:0] address_i,
    input logic                          psen_n_i,
    input logic                          in_valid_i,
    input logic                   [ 7:0] in_data_i,
    input logic                          in_credit_i,
    input logic                          out_valid_i,
    input logic                   [ 7:0] out_data_i,
    input logic                          out_credit_i,
    input logic                          fail_safe_i
);
  import glint_pkg::trip_cause_e;
  import glint_pkg::TRIP_NONE;
  import glint_pkg::TRIP_ILLEGAL_OPCODE;
  import glint_pkg::TRIP_IN_OVERFLOW;
  import glint_pkg::TRIP_OUT_CREDIT_OVERFLOW;
  import glint_pkg::TRIP_WATCHDOG;

  // The cycle after reset release in which the fetch of 00h happens; X is
  // still empty then.
  localparam int unsigned FETCH_START_CYCLE = 1;

  // Cycle model of the X stage: X holds an instruction, and it is in the
  // operand phase of a two-byte instruction.
  bit                x_valid_q;
  bit                x_operand_q;
  // What the cycle just ended leaves for the next one.
  bit                push_prev_q;
  bit          [7:0] push_data_prev_q;
  bit                pop_prev_q;
  bit                trip_pred_q;
  trip_cause_e       trip_pred_cause_q;
  // The bench's own fail-safe prediction, and the cause it recorded at the
  // predicted trip; fail_safe_o as the DUT drove it in the previous cycle,
  // only to measure the cycle in which it rose.
  bit                fail_safe_q;
  trip_cause_e       trip_cause_rec_q;
  bit                dut_fail_safe_q;
  int unsigned       wdog_count_q;

  // One-cycle event flags for the cover points (set for the cycle after the
  // event, so a cover sees each event once).
  bit                ev_addc_ff_01_carry;
  bit                ev_rel_wrap_negative;
  bit                ev_pop_stall_in_credit;
  bit                ev_pop_stall_out_credit;
  bit                ev_pop_stall_both_credits;
  bit                ev_pop_stall;
  bit                ev_push_stall;
  bit                ev_simultaneous_write_pop;
  bit                ev_buffer_full;
  bit                ev_credits_exhausted;
  bit                ev_taken_sjmp;
  bit                ev_taken_jz;
  bit                ev_not_taken_jz;
  bit                ev_trip_illegal_opcode;
  bit                ev_trip_in_overflow;
  bit                ev_trip_out_credit_overflow;
  bit                ev_trip_watchdog;
  bit                ev_wdog_last_cycle;

  function automatic void reset_state();
    x_valid_q         = 1'b0;
    x_operand_q       = 1'b0;
    push_prev_q       = 1'b0;
    push_data_prev_q  = '0;
    pop_prev_q        = 1'b0;
    trip_pred_q       = 1'b0;
    trip_pred_cause_q = TRIP_NONE;
    fail_safe_q       = 1'b0;
    trip_cause_rec_q  = TRIP_NONE;
    dut_fail_safe_q   = 1'b0;
    wdog_count_q      = 0;
    cur_cycle         = 0;
    sender_credits    = IN_CREDITS;
    out_credits       = OUT_CREDITS;
    stall_total       = 0;
    last_push_cycle   = 0;
    trip_seen         = 1'b0;
    trip_cycle        = 0;
    inputs_pending    = 0;
    pushes_cut_by_reset += expected_q.size();
    expected_q.delete();
    if (ref_model != null) begin
      ref_model.reset();
    end
  endfunction

  function automatic void check_reset_values();
    if (acc_i !== 8'h00 || carry_i !== 1'b0 || zero_i !== 1'b1) begin
      report_error($sformatf("in reset: ACC %h C %b Z %b, expected 00 0 1", acc_i, carry_i, zero_i
                   ));
    end
    if (retire_i !== 1'b0 || stall_i !== 1'b0) begin
      report_error($sformatf("in reset: retire %b stall %b", retire_i, stall_i));
    end
    if (trip_cause_i !== TRIP_NONE) begin
      report_error($sformatf("in reset: trip_cause %s", trip_cause_i.name()));
    end
  endfunction

  // Source operand of an ADDC about to retire, for the ADDC corner cover.
  function automatic bit [7:0] addc_source(input bit [7:0] opcode, input bit [7:0] pc,
                                           input bit [7:0] pop_data);
    if (opcode == OPC_ADDC_A_IMM) begin
      return code_image[8'(pc+1)];
    end
    if (opcode[2:0] == CHANNEL_RN) begin
      return pop_data;
    end
    return ref_model.get_r(int'(opcode[2:0]));
  endfunction

  task automatic on_cycle();
    glint_retire_t info;
    glint_step_e   result;
    bit [7:0] pc, opcode, pre_acc, source;
    bit pre_c, legal, pops, pushes, halted, opcode_phase;
    int unsigned nbytes;
    bit exp_fail_safe, exp_stall, exp_retire, exp_flit, branch_taken;
    bit [7:0] exp_address;
    bit trip_ill, trip_in, trip_out, trip_wd, trip;
    trip_cause_e cause;
    bit accepted, pushed_now, popped_now;
    bit [7:0] push_data_now;
    int unsigned cycle, wdog_now;
    bit e_addc, e_rel_wrap, e_sjmp, e_jz, e_not_jz;

    cycle = cur_cycle;
    accepted = 1'b0;
    pushed_now = 1'b0;
    popped_now = 1'b0;
    push_data_now = '0;
    info = '{default: 0};
    e_addc = 1'b0;
    e_rel_wrap = 1'b0;
    e_sjmp = 1'b0;
    e_jz = 1'b0;
    e_not_jz = 1'b0;
    wdog_now = wdog_count_q;

    if (addr_log_enable) begin
      addr_log[cycle]   = address_i;
      psen_n_log[cycle] = psen_n_i;
    end

    // Architectural state: it reflects every retire before this cycle, so
    // this also checks ACC, C and Z in the cycle after each retire.
    if (acc_i !== ref_model.get_acc() || carry_i !== ref_model.get_c()
        || zero_i !== ref_model.get_z()) begin
      report_error($sformatf(
                   "ACC %h C %b Z %b, model ACC %h C %b Z %b (model PC %h)",
                   acc_i,
                   carry_i,
                   zero_i,
                   ref_model.get_acc(),
                   ref_model.get_c(),
                   ref_model.get_z(),
                   ref_model.get_pc()
                   ));
    end

    // A push shows on the output channel in the next cycle, and only then.
    if (out_valid_i !== push_prev_q) begin
      report_error(
          $sformatf(
          "out_valid_o %b, expected %b (push in the previous cycle)", out_valid_i, push_prev_q));
    end else if (out_valid_i && out_data_i !== push_data_prev_q) begin
      report_error($sformatf("out_data_o %h, model pushed %h", out_data_i, push_data_prev_q));
    end
    // in_credit_o pulses in the cycle after each pop, and only then.
    if (in_credit_i !== pop_prev_q) begin
      report_error(
          $sformatf(
          "in_credit_o %b, expected %b (pop in the previous cycle)", in_credit_i, pop_prev_q));
    end

    // fail_safe_o rises in the cycle after a predicted trip and stays until
    // reset. Every expectation below follows the prediction, never the DUT's
    // fail_safe_o or trip_cause, so a rise the bench did not predict is an
    // error of its own.
    exp_fail_safe = fail_safe_q || trip_pred_q;
    if (fail_safe_i === 1'b1 && !exp_fail_safe) begin
      report_error($sformatf(
                   "fail_safe_o high with no trip predicted (trip_cause %s)", trip_cause_i.name()));
    end else if (fail_safe_i !== exp_fail_safe) begin
      report_error($sformatf(
                   "fail_safe_o %b, expected %b%s",
                   fail_safe_i,
                   exp_fail_safe,
                   trip_pred_q ? $sformatf(
                       " (trip %s predicted in cycle %0d)", trip_pred_cause_q.name(), cycle - 1
                   ) : ""
                   ));
    end
    // The measured trip cycle, for the tests to compare with their own
    // expectation: the cycle before fail_safe_o rose.
    if (fail_safe_i === 1'b1 && !dut_fail_safe_q) begin
      trip_seen  = 1'b1;
      trip_cycle = cycle - 1;
    end
    if (trip_pred_q) begin
      trip_cause_rec_q = trip_pred_cause_q;
    end
    if (exp_fail_safe && trip_cause_i !== trip_cause_rec_q) begin
      report_error($sformatf(
                   "trip_cause %s, expected %s", trip_cause_i.name(), trip_cause_rec_q.name()));
    end
    if (!exp_fail_safe && trip_cause_i !== TRIP_NONE) begin
      report_error($sformatf("trip_cause %s before any predicted trip", trip_cause_i.name()));
    end
    // psen_n_o is high in cycle 0 and while halted, low otherwise.
    if (psen_n_i !== (cycle == 0 || exp_fail_safe)) begin
      report_error($sformatf(
                   "psen_n_o %b, expected %b (fail_safe_o predicted %b)",
                   psen_n_i,
                   cycle == 0 || exp_fail_safe,
                   exp_fail_safe
                   ));
    end
    if (cycle <= FETCH_START_CYCLE && address_i !== '0) begin
      report_error($sformatf("address_o %h before the first fetch advanced", address_i));
    end

    // This cycle's trip conditions, from the bench's own counts; the core is
    // halted in every cycle the prediction has it in the fail-safe state.
    halted = exp_fail_safe;
    // The output flit of this cycle as the model predicts it (out_valid_o is
    // checked against it above).
    exp_flit = push_prev_q;
    pc = ref_model.get_pc();
    opcode = code_image[pc];
    legal = op_legal(opcode);
    nbytes = op_bytes(opcode);
    pops = op_pops(opcode);
    pushes = op_pushes(opcode);
    inputs_pending = ref_model.inputs_pending();
    opcode_phase = x_valid_q && !x_operand_q && !halted;
    exp_stall = opcode_phase && legal
        && ((pops && inputs_pending == 0) || (pushes && out_credits == 0));
    trip_ill = opcode_phase && !legal;
    trip_in = in_valid_i && sender_credits == 0;
    trip_out = out_credit_i && out_credits >= OUT_CREDITS;
    trip_wd = wdog_count_q >= WDOG_CYCLES;
    trip = !halted && (trip_ill || trip_in || trip_out || trip_wd);
    if (trip_ill) cause = TRIP_ILLEGAL_OPCODE;
    else if (trip_in) cause = TRIP_IN_OVERFLOW;
    else if (trip_out) cause = TRIP_OUT_CREDIT_OVERFLOW;
    else if (trip_wd) cause = TRIP_WATCHDOG;
    else cause = TRIP_NONE;
    exp_retire = !halted && !trip && x_valid_q && legal && !exp_stall
        && (x_operand_q || nbytes == 1);

    // Code bus: the opcode phase (stalled or not) fetches PC+1; the operand
    // phase fetches PC+2, or the target of a branch taken in the opcode
    // phase, where Z was the one the model holds now.
    if (x_valid_q && !halted) begin
      branch_taken = opcode == OPC_SJMP || (opcode == OPC_JZ && ref_model.get_z());
      if (!x_operand_q) exp_address = pc + 8'd1;
      else if (branch_taken) exp_address = pc + 8'd2 + code_image[8'(pc+1)];
      else exp_address = pc + 8'd2;
      if (address_i !== {7'b0, exp_address}) begin
        report_error($sformatf(
                     "address_o %h, expected %h (PC %h opcode %h%s)",
                     address_i,
                     exp_address,
                     pc,
                     opcode,
                     x_operand_q ? string'(", operand phase") : string'("")
                     ));
      end
    end

    if (!halted && stall_i !== exp_stall) begin
      report_error($sformatf(
                   "stall %b, expected %b (PC %h opcode %h, %0d flits buffered, %0d credits)",
                   stall_i,
                   exp_stall,
                   pc,
                   opcode,
                   inputs_pending,
                   out_credits
                   ));
    end
    if (retire_i !== exp_retire) begin
      report_error($sformatf(
                   "retire %b, expected %b (PC %h opcode %h%s%s)",
                   retire_i,
                   exp_retire,
                   pc,
                   opcode,
                   x_operand_q ? string'(", operand phase") : string'(""),
                   trip ? $sformatf(
                       ", trip %s", cause.name()
                   ) : ""
                   ));
    end
    if (stall_i === 1'b1 && !halted) begin
      stall_total++;
    end

    if (retire_i === 1'b1) begin
      pre_acc = ref_model.get_acc();
      pre_c   = ref_model.get_c();
      result  = ref_model.step(info);
      if (result != STEP_RETIRED) begin
        report_error($sformatf("DUT retired PC %h, model says %s", retire_pc_i, result.name()));
      end else begin
        if (retire_pc_i !== info.pc) begin
          report_error($sformatf("retire_pc %h, model PC %h", retire_pc_i, info.pc));
        end
        num_retired++;
        if (info.popped) num_popped++;
        retire_count_at[info.pc]++;
        pushed_now = info.pushed;
        popped_now = info.popped;
        push_data_now = info.push_data;
        if (info.pushed) begin
          expected_q.push_back(info.push_data);
          num_pushed++;
          last_push_cycle = cycle;
          if (out_credits == 0) begin
            report_error("push retired with no credit in hand");
          end else begin
            out_credits--;
          end
        end
        if (log_enable) begin
          retire_log.push_back('{cycle: cycle, stall_total: stall_total, info: info});
        end
        if (op_is_addc(info.opcode)) begin
          source = addc_source(info.opcode, info.pc, info.pop_data);
          if (pre_acc == 8'hFF && pre_c && source == 8'h01) begin
            e_addc = 1'b1;
          end
        end
        if (info.is_branch && info.taken && code_image[8'(info.pc+1)][7]
            && info.next_pc > info.pc) begin
          e_rel_wrap = 1'b1;
        end
        if (info.opcode == OPC_SJMP) begin
          e_sjmp = 1'b1;
        end
        if (info.opcode == OPC_JZ && info.taken) begin
          e_jz = 1'b1;
        end
        if (info.opcode == OPC_JZ && !info.taken) begin
          e_not_jz = 1'b1;
        end
      end
    end

    // X stage for the next cycle, from the predicted retire (the DUT's strobe
    // is checked against it above).
    if (halted || trip) begin
      x_valid_q = 1'b0;
    end else if (exp_retire) begin
      x_operand_q = 1'b0;
    end else if (opcode_phase && legal && !exp_stall && nbytes == 2) begin
      x_operand_q = 1'b1;
    end
    if (cycle == FETCH_START_CYCLE && !halted && !trip) begin
      x_valid_q = 1'b1;
    end

    // Input channel: a flit with a sender credit is buffered, in order,
    // after this cycle's pop (no bypass into the instruction of this cycle).
    if (in_valid_i === 1'b1 && sender_credits > 0) begin
      ref_model.give_input(in_data_i);
      sender_credits--;
      accepted = 1'b1;
    end
    // The sender's count grows by the predicted in_credit_o pulse (the wire
    // is checked against it above); a pulse on the wire beyond IN_CREDITS is
    // an error of its own.
    if (in_credit_i === 1'b1 && sender_credits >= IN_CREDITS) begin
      report_error("in_credit_o beyond IN_CREDITS");
    end
    if (pop_prev_q) begin
      if (sender_credits >= IN_CREDITS) begin
        report_error("model pop credit beyond IN_CREDITS");
      end else begin
        sender_credits++;
      end
    end
    // Output credits: a pulse counts from the next cycle.
    if (out_credit_i === 1'b1 && out_credits < OUT_CREDITS) begin
      out_credits++;
    end
    if (!halted) begin
      wdog_count_q = exp_flit ? 0 : wdog_count_q + 1;
    end

    // Cover events of this cycle.
    ev_addc_ff_01_carry <= e_addc;
    ev_rel_wrap_negative <= e_rel_wrap;
    ev_taken_sjmp <= e_sjmp;
    ev_taken_jz <= e_jz;
    ev_not_taken_jz <= e_not_jz;
    ev_pop_stall_in_credit <= exp_stall && pops && in_credit_i;
    ev_pop_stall_out_credit <= exp_stall && pops && out_credit_i;
    ev_pop_stall_both_credits <= exp_stall && pops && in_credit_i && out_credit_i;
    ev_pop_stall <= exp_stall && pops;
    ev_push_stall <= exp_stall && pushes;
    ev_simultaneous_write_pop <= accepted && popped_now;
    ev_buffer_full <= inputs_pending == IN_CREDITS;
    ev_credits_exhausted <= out_credits == 0;
    ev_trip_illegal_opcode <= trip && cause == TRIP_ILLEGAL_OPCODE;
    ev_trip_in_overflow <= trip && cause == TRIP_IN_OVERFLOW;
    ev_trip_out_credit_overflow <= trip && cause == TRIP_OUT_CREDIT_OVERFLOW;
    ev_trip_watchdog <= trip && cause == TRIP_WATCHDOG;
    // A flit in the last cycle the watchdog permits.
    ev_wdog_last_cycle <= !halted && exp_flit && wdog_now == WDOG_CYCLES - 1;
    if (e_addc) count_event("cp_addc_ff_01_carry");
    if (e_rel_wrap) count_event("cp_rel_wrap_negative");
    if (e_sjmp) count_event("cp_taken_sjmp");
    if (e_jz) count_event("cp_taken_jz");
    if (e_not_jz) count_event("cp_not_taken_jz");
    if (exp_stall && pops && in_credit_i) count_event("cp_pop_stall_in_credit");
    if (exp_stall && pops && out_credit_i) count_event("cp_pop_stall_out_credit");
    if (exp_stall && pops && in_credit_i && out_credit_i) count_event("cp_pop_stall_both_credits");
    if (exp_stall && pops) count_event("cp_pop_stall");
    if (exp_stall && pushes) count_event("cp_push_stall");
    if (accepted && popped_now) count_event("cp_simultaneous_write_pop");
    if (inputs_pending == IN_CREDITS) count_event("cp_buffer_full");
    if (out_credits == 0) count_event("cp_credits_exhausted");
    if (!halted && exp_flit && wdog_now == WDOG_CYCLES - 1) count_event("cp_wdog_last_cycle");
    if (trip) begin
      case (cause)
        TRIP_ILLEGAL_OPCODE: count_event("cp_trip_illegal_opcode");
        TRIP_IN_OVERFLOW: count_event("cp_trip_in_overflow");
        TRIP_OUT_CREDIT_OVERFLOW: count_event("cp_trip_out_credit_overflow");
        default: count_event("cp_trip_watchdog");
      endcase
    end

    trip_pred_q = trip;
    trip_pred_cause_q = cause;
    fail_safe_q = exp_fail_safe;
    dut_fail_safe_q = (fail_safe_i === 1'b1);
    push_prev_q = pushed_now;
    push_data_prev_q = push_data_now;
    pop_prev_q = popped_now;
    inputs_pending = ref_model.inputs_pending();
    cur_cycle = cycle + 1;
  endtask

  initial begin
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        reset_state();
      end else if (ref_model != null) begin
        on_cycle();
      end
    end
  end

  initial begin
    forever begin
      @(negedge rst_ni);
      reset_edge_count++;
    end
  end

  // Reset values hold from the asserting edge of rst_ni on; a level that was
  // low from time 0 without an edge has reset nothing.
  initial begin
    forever begin
      @(posedge clk_i);
      if (!rst_ni && reset_edge_count != 0) begin
        check_reset_values();
      end
    end
  end

  // Cover points of the test plan that the retire monitor can see.
  cp_addc_ff_01_carry :
  cover property (@(posedge clk_i) ev_addc_ff_01_carry);
  cp_rel_wrap_negative :
  cover property (@(posedge clk_i) ev_rel_wrap_negative);
  cp_pop_stall_in_credit :
  cover property (@(posedge clk_i) ev_pop_stall_in_credit);
  cp_pop_stall_out_credit :
  cover property (@(posedge clk_i) ev_pop_stall_out_credit);
  cp_pop_stall_both_credits :
  cover property (@(posedge clk_i) ev_pop_stall_both_credits);
  cp_pop_stall :
  cover property (@(posedge clk_i) ev_pop_stall);
  cp_push_stall :
  cover property (@(posedge clk_i) ev_push_stall);
  cp_simultaneous_write_pop :
  cover property (@(posedge clk_i) ev_simultaneous_write_pop);
  cp_buffer_full :
  cover property (@(posedge clk_i) ev_buffer_full);
  cp_credits_exhausted :
  cover property (@(posedge clk_i) ev_credits_exhausted);
  cp_taken_sjmp :
  cover property (@(posedge clk_i) ev_taken_sjmp);
  cp_taken_jz :
  cover property (@(posedge clk_i) ev_taken_jz);
  cp_not_taken_jz :
  cover property (@(posedge clk_i) ev_not_taken_jz);
  cp_trip_illegal_opcode :
  cover property (@(posedge clk_i) ev_trip_illegal_opcode);
  cp_trip_in_overflow :
  cover property (@(posedge clk_i) ev_trip_in_overflow);
  cp_trip_out_credit_overflow :
  cover property (@(posedge clk_i) ev_trip_out_credit_overflow);
  cp_trip_watchdog :
  cover property (@(posedge clk_i) ev_trip_watchdog);
  cp_wdog_last_cycle :
  cover property (@(posedge clk_i) ev_wdog_last_cycle);

endmodule
