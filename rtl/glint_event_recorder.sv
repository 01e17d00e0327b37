// glint_event_recorder: timestamped input-change event recorder. Taps a credit
// channel, records each slot's first byte and every change with its time, the
// TIME wrap and the freeze into a circular buffer, and serves it over APB3.
`include "glint_assert.svh"

module glint_event_recorder
  import glint_event_pkg::*;
#(
    parameter int unsigned NUM_SLOTS   = 16,
    parameter int unsigned TICK_CYCLES = 50,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned TIME_BITS   = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ch_valid_i,
    input  data_t                  ch_data_i,
    input  logic                   ch_credit_i,
    input  logic                   freeze_i,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic  [APB_ADDR_W-1:0] paddr_i,
    input  word_t                  pwdata_i,
    output word_t                  prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    output logic                   irq_o
);

  `GLINT_STATIC_RANGE(g_num_slots_range, NUM_SLOTS, NUM_SLOTS_MIN, NUM_SLOTS_MAX)
  `GLINT_STATIC_RANGE(g_tick_cycles_range, TICK_CYCLES, TICK_CYCLES_MIN, TICK_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_depth_range, DEPTH, DEPTH_MIN, DEPTH_MAX)
  `GLINT_STATIC_RANGE(g_depth_pow2, DEPTH, DEPTH_MIN, event_depth_pow2_max(DEPTH))
  `GLINT_STATIC_RANGE(g_time_bits_range, TIME_BITS, TIME_BITS_MIN, TIME_BITS_MAX)

  localparam int unsigned SLOT_IDX_W = event_index_width(NUM_SLOTS);
  localparam int unsigned RAM_ADDR_W = event_index_width(DEPTH);

  logic                          flit_event;
  event_kind_e                   flit_kind;
  logic         [SLOT_IDX_W-1:0] flit_slot;
  data_t                         flit_old;
  data_t                         flit_new;
  logic                          wrap;
  logic                          head_valid;
  event_t                        head;
  logic         [           1:0] dropped;
  logic                          freeze_strobe;
  logic                          snapshot;
  logic                          pop_request;
  logic                          ram_re;
  logic         [RAM_ADDR_W-1:0] ram_raddr;
  event_t                        ram_rdata;
  logic                          full;
  lost_t                         lost;
  word_t                         event_lo;
  word_t                         event_hi;
  logic                          apb_req;
  logic                          apb_write;
  word_index_t                   apb_addr;
  word_t                         apb_wdata;
  word_t                         apb_rdata;
  logic                          apb_error;

  // Observation points of the specification (section "Observation points").
  logic                          ram_we;
  logic         [RAM_ADDR_W-1:0] ram_waddr;
  event_t                        ram_wdata;
  queue_count_t                  queue_count;
  count_t                        event_count;
  logic                          frozen;
  stamp_t                        time_now;

  glint_event_slots #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .ch_valid_i,
      .ch_data_i,
      .flit_event_o(flit_event),
      .flit_kind_o (flit_kind),
      .flit_slot_o (flit_slot),
      .flit_old_o  (flit_old),
      .flit_new_o  (flit_new)
  );

  glint_event_time #(
      .TICK_CYCLES(TICK_CYCLES),
      .TIME_BITS  (TIME_BITS)
  ) u_time (
      .clk_i,
      .rst_ni,
      .time_o(time_now),
      .wrap_o(wrap)
  );

  glint_event_builder #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_builder (
      .clk_i,
      .rst_ni,
      .flit_event_i   (flit_event),
      .flit_kind_i    (flit_kind),
      .flit_slot_i    (flit_slot),
      .flit_old_i     (flit_old),
      .flit_new_i     (flit_new),
      .wrap_i         (wrap),
      .time_i         (time_now),
      .freeze_i,
      .head_valid_o   (head_valid),
      .head_o         (head),
      .queue_count_o  (queue_count),
      .frozen_o       (frozen),
      .freeze_strobe_o(freeze_strobe),
      .dropped_o      (dropped)
  );

  glint_event_buffer #(
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk_i,
      .rst_ni,
      .write_i      (head_valid),
      .event_i      (head),
      .dropped_i    (dropped),
      .snapshot_i   (snapshot),
      .pop_request_i(pop_request),
      .ram_we_o     (ram_we),
      .ram_waddr_o  (ram_waddr),
      .ram_wdata_o  (ram_wdata),
      .ram_re_o     (ram_re),
      .ram_raddr_o  (ram_raddr),
      .ram_rdata_i  (ram_rdata),
      .count_o      (event_count),
      .full_o       (full),
      .lost_o       (lost),
      .event_lo_o   (event_lo),
      .event_hi_o   (event_hi)
  );

  glint_ram #(
      .WIDTH(EVENT_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i,
      .rst_ni,
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  glint_event_regs #(
      .NUM_SLOTS  (NUM_SLOTS),
      .TICK_CYCLES(TICK_CYCLES),
      .DEPTH      (DEPTH),
      .TIME_BITS  (TIME_BITS)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .req_i          (apb_req),
      .write_i        (apb_write),
      .addr_i         (apb_addr),
      .wdata_i        (apb_wdata),
      .rdata_o        (apb_rdata),
      .error_o        (apb_error),
      .count_i        (event_count),
      .full_i         (full),
      .frozen_i       (frozen),
      .queued_i       (head_valid),
      .lost_i         (lost),
      .time_i         (time_now),
      .event_lo_i     (event_lo),
      .event_hi_i     (event_hi),
      .freeze_strobe_i(freeze_strobe),
      .snapshot_o     (snapshot),
      .pop_request_o  (pop_request),
      .irq_o
  );

  glint_apb_slave #(
      .ADDR_WIDTH(APB_ADDR_W)
  ) u_apb (
      .clk_i,
      .rst_ni,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .prdata_o,
      .pready_o,
      .pslverr_o,
      .req_o  (apb_req),
      .write_o(apb_write),
      .addr_o (apb_addr),
      .wdata_o(apb_wdata),
      .rdata_i(apb_rdata),
      .error_i(apb_error)
  );

  `GLINT_ASSERT(a_frozen_no_new_events, $past(frozen) |-> (queue_count <= $past(queue_count)))
  `GLINT_ASSERT(a_count_in_range, event_count <= count_t'(DEPTH))
  `GLINT_ASSERT(a_known_channel, !$isunknown({ch_valid_i, freeze_i}))

endmodule
