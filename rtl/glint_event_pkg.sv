// glint_event_pkg: parameter limits, event kinds and word layout, register
// map and width helpers of the glint_event_recorder input-change event
// recorder. It imports nothing, so that the recorder is usable alone.
package glint_event_pkg;

  // The channel's byte, the slot field, the timestamp field and the event word.
  localparam int unsigned DATA_W = 8;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned EVENT_W = 64;
  localparam int unsigned LOST_W = 16;
  // COUNT holds 0..256, the largest DEPTH.
  localparam int unsigned COUNT_W = 9;

  // The APB port: byte addresses of 8 bits, 32-bit registers.
  localparam int unsigned APB_ADDR_W = 8;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned WORD_INDEX_W = APB_ADDR_W - 2;

  // Entries of the collision queue: one per cause of a cycle (WRAP, flit
  // event, FREEZE) and one more, so that a WRAP beside a flit every clock
  // does not drop an event before the next gap; the last entry is the
  // FREEZE's alone.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = 3;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [LOST_W-1:0] lost_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  // An event's kind; 0 marks the empty word of a read with nothing to read.
  typedef enum logic [3:0] {
    KIND_NONE    = 4'd0,
    KIND_INITIAL = 4'd1,
    KIND_CHANGE  = 4'd2,
    KIND_WRAP    = 4'd3,
    KIND_FREEZE  = 4'd4
  } event_kind_e;

  // The 64-bit event word: EVENT_HI is bits 63:32, EVENT_LO the timestamp.
  typedef struct packed {
    event_kind_e       kind;
    logic [3:0]        reserved_59_56;
    logic [SLOT_W-1:0] slot;
    data_t             old_byte;
    data_t             new_byte;
    stamp_t            stamp;
  } event_t;

  // Byte offsets of the register map.
  typedef enum logic [APB_ADDR_W-1:0] {
    REG_ID            = 8'h00,
    REG_CONFIG        = 8'h04,
    REG_TICK          = 8'h08,
    REG_STATUS        = 8'h0C,
    REG_LOST          = 8'h10,
    REG_TIME          = 8'h14,
    REG_EVENT_LO      = 8'h18,
    REG_EVENT_HI      = 8'h1C,
    REG_IRQ_ENABLE    = 8'h20,
    REG_IRQ_STATUS    = 8'h24,
    REG_IRQ_THRESHOLD = 8'h28
  } reg_offset_e;

  // The interrupt causes; a cause's code is its bit in IRQ_ENABLE and
  // IRQ_STATUS.
  localparam int unsigned NUM_IRQS = 3;
  localparam int unsigned IRQ_THRESHOLD_BIT = 0;
  localparam int unsigned IRQ_FULL_BIT = 1;
  localparam int unsigned IRQ_FROZEN_BIT = 2;

  typedef logic [NUM_IRQS-1:0] irq_set_t;

  // Register layouts; the reserved fields read 0.
  typedef struct packed {
    logic [1:0] reserved_31_30;
    logic [5:0] time_bits;
    logic       reserved_23;
    logic [6:0] num_slots;
    logic [6:0] reserved_15_9;
    count_t     depth;
  } config_word_t;

  typedef struct packed {
    logic [12:0] reserved_31_19;
    logic        queued;
    logic        frozen;
    logic        full;
    logic [6:0]  reserved_15_9;
    count_t      count;
  } status_word_t;

  // A package is linted alone too, where nothing uses its constants; the
  // recorder's top and units use them.
  /* verilator lint_off UNUSEDPARAM */

  localparam word_t ID_VALUE = 32'h4552_0100;  // "ER", version 1.0

  localparam event_t EVENT_NONE = '0;
  localparam lost_t LOST_MAX = '1;
  localparam irq_set_t NO_IRQS = '0;

  // Legal parameter ranges of glint_event_recorder, checked at elaboration.
  // A scan frame of up to 64 slots (the slot field holds 255, CONFIG's 127);
  // a tick of up to 65,536 cycles; a buffer of 16 to 256 events, a power of
  // two, which two macros of 256 words hold; TIME of 4 to 32 bits, the
  // timestamp field.
  localparam int unsigned NUM_SLOTS_MIN = 1;
  localparam int unsigned NUM_SLOTS_MAX = 64;
  localparam int unsigned TICK_CYCLES_MIN = 1;
  localparam int unsigned TICK_CYCLES_MAX = 65536;
  localparam int unsigned DEPTH_MIN = 16;
  localparam int unsigned DEPTH_MAX = 256;
  localparam int unsigned TIME_BITS_MIN = 4;
  localparam int unsigned TIME_BITS_MAX = STAMP_W;

  /* verilator lint_on UNUSEDPARAM */

  // Width of a counter that holds 0..max_value.
  function automatic int unsigned event_count_width(input int unsigned max_value);
    return (max_value < 2) ? 1 : $clog2(max_value + 1);
  endfunction

  // Width of an index into depth entries (at least one bit).
  function automatic int unsigned event_index_width(input int unsigned depth);
    return (depth < 2) ? 1 : $clog2(depth);
  endfunction

  // The upper limit of DEPTH's second range check: DEPTH_MAX for a power of
  // two, 0 otherwise, so that a DEPTH of no power of two fails the range
  // check with DEPTH's own name in the message.
  function automatic int unsigned event_depth_pow2_max(input int unsigned depth);
    return ((depth & (depth - 1)) == 0) ? DEPTH_MAX : 0;
  endfunction

endpackage
