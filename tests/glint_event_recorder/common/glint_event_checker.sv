// glint_event_checker: the recorder benches' monitor. It runs the bench's
// cycle model on the recorder's inputs as they are at each clock edge and
// compares every output and observation net with it in the middle of every
// cycle; it checks every event's timestamp against the specification's
// formula and holds the cover points shared by both benches.
module glint_event_checker
  import glint_bench_pkg::*;
  import glint_event_model_pkg::*;
#(
    parameter int unsigned NUM_SLOTS   = 16,
    parameter int unsigned TICK_CYCLES = 50,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned TIME_BITS   = 32,
    parameter int unsigned MAX_CYCLES  = 200000
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ch_valid_i,
    input logic [ 7:0] ch_data_i,
    input logic        freeze_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [ 7:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic        irq_i,
    // observation nets of the recorder's top
    input logic        ram_we_i,
    input logic [ 7:0] ram_waddr_i,
    input logic [63:0] ram_wdata_i,
    input logic [ 2:0] queue_count_i,
    input logic [ 8:0] event_count_i,
    input logic        frozen_i,
    input logic [31:0] time_now_i
);
  glint_bench_checker       checks;
  glint_event_model         model;

  // Figures for the targets, read by the benches through the hierarchy,
  // which Verilator's usage tracking does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned              last_write_cycle;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned              exact_stamps;
  int unsigned              write_run;
  int unsigned              longest_write_run;
  int unsigned              events_written;
  int unsigned              returned_events;
  // edge flags of the latest step, for the cover points
  bit                       f_overwrite;
  bit                       f_race;
  bit                       f_stale;
  bit                       f_hi_empty;
  bit                       f_drop;
  bit                       f_three;
  bit                       f_two;
  bit                       f_freeze_flit;
  bit                       f_lo_empty;
  bit                       f_misaligned;
  bit                       f_unmapped;
  bit                       f_ro_write;
  bit                       f_w1c_strobe;
  bit                       f_lost_saturated;
  bit                       f_freeze_again;
  bit                       f_wrap_flit;
  bit                       f_pop_full;
  bit                       f_returned_initial;
  bit                       f_returned_change;
  bit                       f_returned_wrap;
  bit                       f_returned_freeze;
  logic                     freeze_seen_q;
  bit                 [2:0] irq_status_m;
  bit                 [2:0] irq_enable_m;

  bit                       trace_on;

  initial begin
    trace_on = $test$plusargs("TRACE");
    checks = new("tb_glint_event_recorder", 20, MAX_CYCLES);
    model = new(NUM_SLOTS, TICK_CYCLES, DEPTH, TIME_BITS);
    exact_stamps = 0;
    write_run = 0;
    longest_write_run = 0;
    events_written = 0;
    returned_events = 0;
    freeze_seen_q = 1'b0;
    clear_flags();
  end

  function automatic void clear_flags();
    f_overwrite = 0;
    f_race = 0;
    f_stale = 0;
    f_hi_empty = 0;
    f_drop = 0;
    f_three = 0;
    f_two = 0;
    f_freeze_flit = 0;
    f_lo_empty = 0;
    f_misaligned = 0;
    f_unmapped = 0;
    f_ro_write = 0;
    f_w1c_strobe = 0;
    f_lost_saturated = 0;
    f_freeze_again = 0;
    f_wrap_flit = 0;
    f_pop_full = 0;
    f_returned_initial = 0;
    f_returned_change = 0;
    f_returned_wrap = 0;
    f_returned_freeze = 0;
  endfunction

  function automatic void check_stamp(string what, bit [63:0] word, int unsigned cause);
    checks.check_count++;
    if (word[31:0] !== model.time_of_cycle(cause)) begin
      checks.report_error($sformatf(
                          "%s %h caused in cycle %0d has timestamp %0h, TIME of that cycle is %0h",
                          what,
                          word,
                          cause,
                          word[31:0],
                          model.time_of_cycle(
                              cause
                          )
                          ));
    end else begin
      exact_stamps++;
    end
  endfunction

  // The model's flops reset with rst_ni, as asynchronous-reset flops do.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_ni) begin
    if (model != null) model.reset();
    if (checks != null) checks.reset_n = 1'b0;
    write_run = 0;
  end
  /* verilator lint_on BLKSEQ */

  // The clock edge: the inputs of the cycle it ends, before any flop moves.
  // Bench process: the model and the flags are read at once.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (model != null) begin
      clear_flags();
      if (rst_ni !== 1'b1) begin
        model.reset();
        irq_status_m = 0;
        irq_enable_m = 0;
      end else begin
        bit setup;
        bit [2:0] status_before;
        int unsigned lost_before;
        setup = psel_i === 1'b1 && penable_i !== 1'b1;
        status_before = model.irq_status;
        lost_before = int'(model.lost);
        f_lo_empty = setup && pwrite_i === 1'b0 && paddr_i == ADDR_EVENT_LO && model.count == 0;
        f_misaligned = setup && paddr_i[1:0] != 2'b00;
        f_unmapped = setup && paddr_i[1:0] == 2'b00 && paddr_i > ADDR_LAST;
        f_ro_write = setup && pwrite_i === 1'b1 && paddr_i < ADDR_IRQ_ENABLE && paddr_i[1:0] == 0;
        f_freeze_again = freeze_i === 1'b1 && model.frozen && !freeze_seen_q;
        f_pop_full = 1'b0;
        if ($isunknown(
                {ch_valid_i, freeze_i, psel_i}
            ) || (ch_valid_i === 1'b1 && $isunknown(
                ch_data_i
            )) || (psel_i === 1'b1 && $isunknown(
                {penable_i, pwrite_i, paddr_i, pwdata_i}
            ))) begin
          checks.report_error("the bench drives an unknown input into the recorder");
        end
        model.step(ch_valid_i, ch_data_i, freeze_i, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i);
        irq_status_m = model.irq_status;
        irq_enable_m = model.irq_enable;
        f_overwrite = model.last_overwrite;
        f_race = model.last_pop_race;
        f_stale = model.last_stale_read;
        f_hi_empty = model.last_hi_read && model.last_hi_empty;
        f_drop = model.last_drops != 0;
        f_three = model.last_candidates == 3;
        f_two = model.last_candidates == 2;
        f_freeze_flit = model.last_freeze_strobe && ch_valid_i === 1'b1;
        f_wrap_flit = model.last_wrap_accepted && model.last_candidates >= 2;
        f_w1c_strobe = setup && pwrite_i === 1'b1 && paddr_i == ADDR_IRQ_STATUS &&
            ((pwdata_i[2:0] & model.irq_status & ~status_before) != 0);
        f_lost_saturated = lost_before != int'(LOST_MAX) && model.lost == LOST_MAX;
        f_pop_full = model.last_pop && !model.last_pop_race && model.count == DEPTH - 1 &&
            !model.last_overwrite;
        if (model.last_returned_valid) begin
          returned_events++;
          check_stamp("event read by the host", model.last_returned.word,
                      model.last_returned.cause);
          case (kind_of(
              model.last_returned.word[63:60]
          ))
            KIND_INITIAL: f_returned_initial = 1;
            KIND_CHANGE: f_returned_change = 1;
            KIND_WRAP: f_returned_wrap = 1;
            KIND_FREEZE: f_returned_freeze = 1;
            default: ;
          endcase
        end
      end
      freeze_seen_q <= freeze_i === 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic void compare(string name, logic [63:0] actual, logic [63:0] expected);
    checks.check_count++;
    if (actual !== expected)
      checks.report_mismatch(name, $sformatf("%0h", actual), $sformatf("%0h", expected));
  endfunction

  // Mid-cycle: every output and observation net against the model.
  // Bench process: the run counters are read by the tests at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk_i) begin
    if (model != null && checks != null) begin
      checks.reset_n = rst_ni;
      if (rst_ni === 1'b1) begin
        checks.start_cycle(model.cycle);
        if (trace_on) begin
          $display(
              "trace cycle %0d: valid %b data %h freeze %b psel %b penable %b addr %h q %0d count %0d we %b %h",
              model.cycle, ch_valid_i, ch_data_i, freeze_i, psel_i, penable_i, paddr_i,
              queue_count_i, event_count_i, ram_we_i, ram_wdata_i);
        end
        compare("pready_o", 64'(pready_i), 64'(model.pready));
        compare("pslverr_o", 64'(pslverr_i), 64'(model.pslverr));
        compare("prdata_o", 64'(prdata_i), 64'(model.prdata));
        compare("irq_o", 64'(irq_i), 64'(model.irq));
        compare("queue_count", 64'(queue_count_i), 64'(model.queue_count()));
        compare("event_count", 64'(event_count_i), 64'(model.count));
        compare("frozen", 64'(frozen_i), 64'(model.frozen));
        compare("time_now", 64'(time_now_i), 64'(model.time_now));
        compare("ram_we", 64'(ram_we_i), 64'(model.write_now()));
        if (model.write_now()) begin
          compare("ram_waddr", 64'(ram_waddr_i), 64'(model.wptr));
          compare("ram_wdata", ram_wdata_i, model.head_word());
          check_stamp("event written", model.head_word(), model.queue[0].cause);
          events_written++;
          last_write_cycle = model.cycle;
        end
        if (ram_we_i === 1'b1) begin
          write_run++;
          if (write_run > longest_write_run) longest_write_run = write_run;
        end else begin
          write_run = 0;
        end
      end else begin
        compare("pready_o in reset", 64'(pready_i), 64'h0);
        compare("pslverr_o in reset", 64'(pslverr_i), 64'h0);
        compare("prdata_o in reset", 64'(prdata_i), 64'h0);
        compare("irq_o in reset", 64'(irq_i), 64'h0);
        compare("ram_we in reset", 64'(ram_we_i), 64'h0);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Cover points (shared by both benches)
  // ---------------------------------------------------------------------------

  cp_initial_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i && ram_wdata_i[63:60] == 4'd1);
  cp_change_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i && ram_wdata_i[63:60] == 4'd2);
  cp_wrap_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i && ram_wdata_i[63:60] == 4'd3);
  cp_freeze_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i && ram_wdata_i[63:60] == 4'd4);
  cp_write_run_2_depth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_run == 2 * DEPTH);
  cp_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) event_count_i == 9'(DEPTH));
  cp_overwrite :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_overwrite);
  cp_pop_race :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_race);
  cp_stale_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_stale);
  cp_pop_on_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_pop_full);
  cp_hi_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_hi_empty);
  cp_lo_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_lo_empty);
  cp_queue_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_drop);
  cp_two_causes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_two);
  cp_three_causes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_three);
  cp_wrap_with_flit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_wrap_flit);
  cp_queue_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_count_i == 3'd4);
  cp_freeze_with_flit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_freeze_flit);
  cp_freeze_again :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_freeze_again);
  cp_lost_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_lost_saturated);
  cp_pslverr_misaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_misaligned);
  cp_pslverr_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_unmapped);
  cp_pslverr_ro_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_ro_write);
  cp_w1c_strobe_wins :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_w1c_strobe);
  cp_irq_threshold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i && irq_status_m[0] &&
                  irq_enable_m == 3'b001);
  cp_irq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i && irq_status_m[1] &&
                  irq_enable_m == 3'b010);
  cp_irq_frozen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i && irq_status_m[2] &&
                  irq_enable_m == 3'b100);
  cp_read_initial :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_returned_initial);
  cp_read_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_returned_change);
  cp_read_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_returned_wrap);
  cp_read_freeze :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f_returned_freeze);

endmodule
