// Sender BFM of the input channel: sends queued flits in order, one credit
// each, with random idle gaps. A credit pulse seen in cycle t is spendable
// from cycle t+1. A violation mode sends one flit without waiting for credit,
// and says so when a credit was held and the flit was a legal one after all.
module glint_sender_bfm #(
    parameter int unsigned IN_CREDITS = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       in_valid_o,
    output logic [7:0] in_data_o,
    input  logic       in_credit_i
);
  // keeps the gap stream apart from the other BFMs' streams on one bench seed
  localparam bit [31:0] SEED_SALT = 32'h5E4D_E001;

  int unsigned sent_count;
  // flits sent while holding no credit (only ever through violate_next)
  int unsigned violations_sent;
  // flits marked by violate_next() that left with a credit held, so legal
  int unsigned violations_missed;

  bit [7:0] pending_q[$];
  bit violate_pending;
  // the flit of the latest violate_next() left with no credit held
  bit violation_done_q;
  bit report_on;
  int unsigned gap_min;
  int unsigned gap_max;
  int unsigned credits_q;
  int unsigned idle_left_q;
  int unsigned error_count;
  // The BFM's own stream, made by set_seed() or, failing that, from the
  // simulator's seed at the first draw. No initial block touches it, so a
  // set_seed() at time 0 holds whichever initial block runs first.
  glint_tb_pkg::glint_rng rng;
  // the flit on in_valid_o left under violate_next(), credit or not
  logic armed_flit_q;
  // credits held, counted from the channel wires alone for the assertion
  int unsigned wire_credits_q;

  // counts run across resets; the settings hold until changed
  initial begin
    sent_count = 0;
    violations_sent = 0;
    violations_missed = 0;
    violate_pending = 1'b0;
    violation_done_q = 1'b0;
    report_on = 1'b1;
    gap_min = 0;
    gap_max = 0;
    error_count = 0;
  end

  task automatic send(input bit [7:0] data);
    pending_q.push_back(data);
  endtask

  task automatic set_gaps(input int unsigned min_gap, input int unsigned max_gap);
    if (max_gap < min_gap) $fatal(1, "glint_sender_bfm: gap range %0d..%0d", min_gap, max_gap);
    gap_min = min_gap;
    gap_max = max_gap;
  endtask

  // A bench seed must reproduce the gaps whatever the simulator's own seed
  // and whatever other processes draw; without one they follow the
  // simulator's seed.
  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic int unsigned draw(input int unsigned lo, input int unsigned hi);
    if (rng == null) rng = new($urandom);
    return rng.range(lo, hi);
  endfunction

  task automatic violate_next();
    violate_pending  = 1'b1;
    violation_done_q = 1'b0;
  endtask

  // A credit in hand turns the marked flit into a legal one; a test that
  // meant to overflow the partner must be able to tell.
  function automatic bit violation_done();
    return violation_done_q;
  endfunction

  // $error fails the run, yet a test that returns an excess credit on purpose
  // must pass; errors() keeps counting while the message is off.
  task automatic report_errors(input bit on);
    report_on = on;
  endtask

  function automatic int unsigned queued();
    return pending_q.size();
  endfunction

  // credits returned beyond IN_CREDITS, each also reported by $error
  function automatic int unsigned errors();
    return error_count;
  endfunction

  // Flits queued before rst_ni falls belong to the run being reset; those
  // queued while it is low go out after it.
  always @(negedge rst_ni) begin
    pending_q.delete();
    violate_pending <= 1'b0;
  end

  // Bench process: its temporaries, its random stream and the flags shared
  // with violate_next() update at once; both outputs come from nonblocking
  // assignments, so they are flops.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_o   <= 1'b0;
      in_data_o    <= 8'h00;
      credits_q    <= IN_CREDITS;
      idle_left_q  <= 0;
      armed_flit_q <= 1'b0;
    end else begin
      int unsigned credits_now;
      bit          send_now;
      // this cycle's credit pulse already counts for the flit of the next
      credits_now = credits_q + int'(in_credit_i);
      if (credits_now > IN_CREDITS) begin
        error_count <= error_count + 1;
        if (report_on) begin
          $error("glint_sender_bfm: credit returned beyond the %0d the sender may hold",
                 IN_CREDITS);
        end
        credits_now = IN_CREDITS;
      end
      send_now = pending_q.size() != 0 && idle_left_q == 0 && (credits_now != 0 || violate_pending);
      armed_flit_q <= send_now && violate_pending;
      if (send_now) begin
        in_valid_o <= 1'b1;
        in_data_o  <= pending_q[0];
        sent_count <= sent_count + 1;
        if (violate_pending && credits_now == 0) begin
          violations_sent <= violations_sent + 1;
          violation_done_q = 1'b1;
        end else if (violate_pending) begin
          violations_missed <= violations_missed + 1;
          $warning(
              "glint_sender_bfm: flit %02h marked by violate_next() left with %0d credits held: no violation",
              pending_q[0], credits_now);
        end
        void'(pending_q.pop_front());
        violate_pending = 1'b0;
        credits_q   <= (credits_now != 0) ? credits_now - 1 : 0;
        idle_left_q <= draw(gap_min, gap_max);
      end else begin
        in_valid_o  <= 1'b0;
        credits_q   <= credits_now;
        idle_left_q <= (idle_left_q != 0) ? idle_left_q - 1 : 0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Credits held in a cycle: those of reset, less one per earlier flit, plus
  // one per earlier pulse, so a pulse of this cycle does not count yet. A
  // flit sent with none held cannot go below zero, an excess pulse not above
  // IN_CREDITS: both are the partner's or the violation's business.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_credits_q <= IN_CREDITS;
    end else begin
      int unsigned after_flit;
      after_flit = (in_valid_o && wire_credits_q != 0) ? wire_credits_q - 1 : wire_credits_q;
      wire_credits_q <= (in_credit_i && after_flit < IN_CREDITS) ? after_flit + 1 : after_flit;
    end
  end

  sender_flit_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_o && !armed_flit_q |-> wire_credits_q != 0)
  else $error("glint_sender_bfm: flit %02h sent with no credit held", in_data_o);

endmodule
