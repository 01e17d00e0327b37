// glint_event_buffer: circular-buffer control of glint_event_recorder. Write
// and read pointers, COUNT, overwrite of the oldest event when full, the
// saturating lost count, the oldest event from the RAM or its bypass, and the
// read snapshot that keeps a host's read pair whole.
`include "glint_assert.svh"

module glint_event_buffer
  import glint_event_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    // Derived; not to be overridden.
    localparam int unsigned ADDR_W = event_index_width(DEPTH)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_i,
    input  event_t              event_i,
    input  logic   [       1:0] dropped_i,
    input  logic                snapshot_i,
    input  logic                pop_request_i,
    output logic                ram_we_o,
    output logic   [ADDR_W-1:0] ram_waddr_o,
    output event_t              ram_wdata_o,
    output logic                ram_re_o,
    output logic   [ADDR_W-1:0] ram_raddr_o,
    input  event_t              ram_rdata_i,
    output count_t              count_o,
    output logic                full_o,
    output lost_t               lost_o,
    output word_t               event_lo_o,
    output word_t               event_hi_o
);

  `GLINT_STATIC_RANGE(g_depth_range, DEPTH, DEPTH_MIN, DEPTH_MAX)
  `GLINT_STATIC_RANGE(g_depth_pow2, DEPTH, DEPTH_MIN, event_depth_pow2_max(DEPTH))

  typedef logic [ADDR_W-1:0] addr_t;

  localparam count_t COUNT_FULL = count_t'(DEPTH);
  localparam count_t COUNT_EMPTY = '0;
  localparam addr_t ADDR_ZERO = '0;
  localparam lost_t LOST_ZERO = '0;
  localparam word_t WORD_ZERO = '0;

  addr_t wr_ptr_d;
  addr_t wr_ptr_q;
  addr_t rd_ptr_d;
  addr_t rd_ptr_q;
  count_t count_d;
  count_t count_q;
  lost_t lost_d;
  lost_t lost_q;
  logic full;
  logic not_empty;
  logic pop;
  logic overwrite;
  logic bypass_d;
  logic bypass_q;
  event_t bypass_event_q;
  event_t oldest;
  logic snap_valid_d;
  logic snap_valid_q;
  logic snap_event_d;
  logic snap_event_q;
  logic snap_stale_d;
  logic snap_stale_q;
  word_t snap_word_d;
  word_t snap_word_q;
  logic [LOST_W:0] lost_sum;

  assign full = (count_q == COUNT_FULL);
  assign not_empty = (count_q != COUNT_EMPTY);

  // A pop takes the snapshot's event only while it is still the oldest; an
  // overwrite is a write into a full buffer that no pop makes room for.
  assign pop = pop_request_i && snap_valid_q && snap_event_q && !snap_stale_q;
  assign overwrite = full && write_i && !pop;

  assign wr_ptr_d = write_i ? wr_ptr_q + addr_t'(1) : wr_ptr_q;
  assign rd_ptr_d = (pop || overwrite) ? rd_ptr_q + addr_t'(1) : rd_ptr_q;
  always_comb begin
    count_d = count_q;
    if (!overwrite) begin
      count_d = count_q + count_t'(write_i) - count_t'(pop);
    end
  end

  assign lost_sum = (LOST_W + 1)'(lost_q) + (LOST_W + 1)'(overwrite) + (LOST_W + 1)'(dropped_i);
  assign lost_d   = lost_sum[LOST_W] ? LOST_MAX : lost_sum[LOST_W-1:0];

  // The RAM reads the next oldest entry at every edge. When the same edge
  // writes that entry, the RAM's answer is undefined and is thrown away: the
  // oldest event is then the written word, kept for one cycle.
  assign bypass_d = write_i && (wr_ptr_q == rd_ptr_d);
  assign oldest   = bypass_q ? bypass_event_q : ram_rdata_i;

  // EVENT_LO takes the snapshot of the oldest event's upper word; EVENT_HI
  // returns and ends it. An overwrite from EVENT_LO's edge on makes it stale.
  always_comb begin
    snap_valid_d = snap_valid_q;
    snap_event_d = snap_event_q;
    snap_stale_d = snap_stale_q || overwrite;
    snap_word_d  = snap_word_q;
    if (snapshot_i) begin
      snap_valid_d = 1'b1;
      snap_event_d = not_empty;
      snap_stale_d = overwrite;
      snap_word_d  = not_empty ? oldest[EVENT_W-1:STAMP_W] : WORD_ZERO;
    end else if (pop_request_i) begin
      snap_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= ADDR_ZERO;
      rd_ptr_q     <= ADDR_ZERO;
      count_q      <= COUNT_EMPTY;
      lost_q       <= LOST_ZERO;
      bypass_q     <= 1'b0;
      snap_valid_q <= 1'b0;
      snap_event_q <= 1'b0;
      snap_stale_q <= 1'b0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      count_q      <= count_d;
      lost_q       <= lost_d;
      bypass_q     <= bypass_d;
      snap_valid_q <= snap_valid_d;
      snap_event_q <= snap_event_d;
      snap_stale_q <= snap_stale_d;
    end
  end

  // Data: the bypass word is read only with bypass_q, the snapshot word only
  // with snap_valid_q.
  always_ff @(posedge clk_i) begin
    if (bypass_d) begin
      bypass_event_q <= event_i;
    end
    snap_word_q <= snap_word_d;
  end

  assign ram_we_o = write_i;
  assign ram_waddr_o = wr_ptr_q;
  assign ram_wdata_o = event_i;
  assign ram_re_o = 1'b1;
  assign ram_raddr_o = rd_ptr_d;

  assign count_o = count_q;
  assign full_o = full;
  assign lost_o = lost_q;
  assign event_lo_o = not_empty ? oldest[STAMP_W-1:0] : WORD_ZERO;
  assign event_hi_o = snap_valid_q ? snap_word_q : WORD_ZERO;

  `GLINT_ASSERT(a_count_in_range, count_q <= COUNT_FULL)
  `GLINT_ASSERT(a_pointers_match_count, (wr_ptr_q - rd_ptr_q) == addr_t'(count_q))
  `GLINT_ASSERT(a_pop_not_empty, pop |-> not_empty)
  `GLINT_ASSERT(a_read_steps_on_pop_or_overwrite, !(pop || overwrite) |=> rd_ptr_q == $past
                                                  (rd_ptr_q))
  `GLINT_ASSERT(a_write_steps_on_write, !write_i |=> wr_ptr_q == $past(wr_ptr_q))
  `GLINT_ASSERT(a_overwrite_keeps_full, overwrite |=> full)
  `GLINT_ASSERT(a_lost_never_falls, 1'b1 |=> lost_q >= $past(lost_q))
  `GLINT_ASSERT(a_lost_counts, (lost_q != LOST_MAX) |=> (lost_q == LOST_MAX || lost_q == $past
                               (lost_q) + lost_t'($past(overwrite)) + lost_t'($past(dropped_i))))
  `GLINT_ASSERT(a_one_strobe, !(snapshot_i && pop_request_i))
  `GLINT_ASSERT(a_oldest_known, (snapshot_i && not_empty) |-> !$isunknown(oldest))
  `GLINT_ASSERT(a_known_write, !$isunknown({write_i, dropped_i, snapshot_i, pop_request_i}))
  `GLINT_ASSERT_RESET(
      a_reset_values,
      count_q == COUNT_EMPTY && wr_ptr_q == ADDR_ZERO && rd_ptr_q == ADDR_ZERO && lost_q == LOST_ZERO && !snap_valid_q)

endmodule
