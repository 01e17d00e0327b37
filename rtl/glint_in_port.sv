// glint_in_port: input credit port. A circular buffer of IN_CREDITS bytes in
// flops, the count of credits the sender holds, the in_credit_o pulse that
// returns a freed slot, and the input-overflow trip.
`include "glint_assert.svh"

module glint_in_port
  import glint_pkg::*;
#(
    parameter int unsigned IN_CREDITS = 4
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    input  data_t in_data_i,
    output logic  in_credit_o,
    input  logic  pop_i,
    output logic  not_empty_o,
    output data_t head_data_o,
    output logic  overflow_o
);

  `GLINT_STATIC_RANGE(g_in_credits_range, IN_CREDITS, IN_CREDITS_MIN, IN_CREDITS_MAX)

  localparam int unsigned COUNT_W = count_width(IN_CREDITS);
  localparam int unsigned INDEX_W = index_width(IN_CREDITS);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  localparam count_t COUNT_ZERO = '0;
  localparam count_t COUNT_ONE = count_t'(1);
  localparam count_t COUNT_FULL = count_t'(IN_CREDITS);
  localparam index_t INDEX_FIRST = '0;
  localparam index_t INDEX_ONE = index_t'(1);
  localparam index_t INDEX_LAST = index_t'(IN_CREDITS - 1);

  data_t  buffer_q          [IN_CREDITS];
  data_t  buffer_d          [IN_CREDITS];
  index_t write_index_q;
  index_t write_index_d;
  index_t read_index_q;
  index_t read_index_d;
  count_t occupancy_q;
  count_t occupancy_d;
  count_t sender_credits_q;
  count_t sender_credits_d;
  logic   credit_return_q;
  logic   sender_has_credit;
  logic   write_en;

  // Both depend only on in_valid_i and flops, never on pop_i: the supervisor
  // turns overflow_o into halt, which gates the pop in the fetch unit.
  assign sender_has_credit = (sender_credits_q != COUNT_ZERO);
  assign write_en          = in_valid_i && sender_has_credit;
  assign overflow_o        = in_valid_i && !sender_has_credit;

  // Indices wrap at IN_CREDITS by compare, so any depth works, not only a
  // power of two.
  function automatic index_t next_index(input index_t index);
    return (index == INDEX_LAST) ? INDEX_FIRST : index + INDEX_ONE;
  endfunction

  always_comb begin
    buffer_d = buffer_q;
    if (write_en) begin
      buffer_d[write_index_q] = in_data_i;
    end
  end

  always_comb begin
    write_index_d = write_index_q;
    read_index_d  = read_index_q;
    if (write_en) begin
      write_index_d = next_index(write_index_q);
    end
    if (pop_i) begin
      read_index_d = next_index(read_index_q);
    end
  end

  always_comb begin
    occupancy_d = occupancy_q;
    unique case ({
      write_en, pop_i
    })
      2'b10:   occupancy_d = occupancy_q + COUNT_ONE;
      2'b01:   occupancy_d = occupancy_q - COUNT_ONE;
      default: occupancy_d = occupancy_q;
    endcase
  end

  // The sender spends a credit on each flit received and regains one on each
  // in_credit_o pulse.
  always_comb begin
    sender_credits_d = sender_credits_q;
    unique case ({
      write_en, credit_return_q
    })
      2'b10:   sender_credits_d = sender_credits_q - COUNT_ONE;
      2'b01:   sender_credits_d = sender_credits_q + COUNT_ONE;
      default: sender_credits_d = sender_credits_q;
    endcase
  end

  // Buffer storage is not reset: an entry is never read before it is written.
  always_ff @(posedge clk_i) begin
    buffer_q <= buffer_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q    <= INDEX_FIRST;
      read_index_q     <= INDEX_FIRST;
      occupancy_q      <= COUNT_ZERO;
      sender_credits_q <= COUNT_FULL;
      credit_return_q  <= 1'b0;
    end else begin
      write_index_q    <= write_index_d;
      read_index_q     <= read_index_d;
      occupancy_q      <= occupancy_d;
      sender_credits_q <= sender_credits_d;
      credit_return_q  <= pop_i;
    end
  end

  assign in_credit_o = credit_return_q;
  assign not_empty_o = (occupancy_q != COUNT_ZERO);
  assign head_data_o = buffer_q[read_index_q];

`ifndef SYNTHESIS
  // Widened so that the sum of the three terms cannot overflow.
  logic [COUNT_W+1:0] credit_total;
  assign credit_total = {2'b00, occupancy_q} + {2'b00, sender_credits_q} +
      {{(COUNT_W + 1) {1'b0}}, credit_return_q};
`endif

  `GLINT_ASSERT(a_credit_conservation, credit_total == (COUNT_W + 2)'(IN_CREDITS))
  // Zero-extended so that the range checks are not constant at depths whose
  // count or index width is exactly full.
  `GLINT_ASSERT(a_occupancy_max, {1'b0, occupancy_q} <= {1'b0, COUNT_FULL})
  `GLINT_ASSERT(a_write_index_range, {1'b0, write_index_q} <= {1'b0, INDEX_LAST})
  `GLINT_ASSERT(a_read_index_range, {1'b0, read_index_q} <= {1'b0, INDEX_LAST})
  `GLINT_ASSERT(a_no_pop_when_empty, pop_i |-> not_empty_o)
  // No honored flit is dropped: a sender holding a credit always finds a free
  // slot, so a write never lands on an unread entry.
  `GLINT_ASSERT(a_write_has_room, write_en |-> (occupancy_q != COUNT_FULL))
  `GLINT_ASSERT(a_credit_after_pop, 1'b1 |=> (in_credit_o == $past(pop_i)))
  `GLINT_ASSERT_RESET(a_reset_values,
                      !in_credit_o && !not_empty_o && sender_credits_q == COUNT_FULL)

endmodule
