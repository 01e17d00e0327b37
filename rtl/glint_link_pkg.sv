// glint_link_pkg: parameter limits, check kinds, register map, counter and
// capture types and width helpers of the glint_link_monitor credit-channel
// link monitor. It imports nothing, so that the monitor is usable alone.
package glint_link_pkg;

  // The channel's data width, the counters' and the cycle counter's.
  localparam int unsigned DATA_W = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CYCLE_W = 32;

  // The APB port: byte addresses of 8 bits, 32-bit registers.
  localparam int unsigned APB_ADDR_W = 8;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned WORD_INDEX_W = APB_ADDR_W - 2;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // The checks. A check's code is its bit in FLAGS, MASK and the capture's
  // kind set, and the capture names the lowest code of a cycle's set.
  typedef enum logic [2:0] {
    CHECK_NO_CREDIT       = 3'd0,
    CHECK_CREDIT_OVERFLOW = 3'd1,
    CHECK_SEQUENCE        = 3'd2,
    CHECK_FLIT_TIMEOUT    = 3'd3,
    CHECK_CREDIT_TIMEOUT  = 3'd4
  } check_kind_e;

  localparam int unsigned NUM_CHECKS = 5;

  typedef logic [NUM_CHECKS-1:0] check_set_t;

  // Byte offsets of the register map.
  typedef enum logic [APB_ADDR_W-1:0] {
    REG_ID                 = 8'h00,
    REG_CONFIG             = 8'h04,
    REG_FLAGS              = 8'h08,
    REG_MASK               = 8'h0C,
    REG_CLEAR              = 8'h10,
    REG_CREDIT_MODEL       = 8'h14,
    REG_FLIT_COUNT         = 8'h18,
    REG_FRAME_COUNT        = 8'h1C,
    REG_CREDIT_COUNT       = 8'h20,
    REG_ERR_NO_CREDIT      = 8'h24,
    REG_ERR_OVERFLOW       = 8'h28,
    REG_ERR_SEQUENCE       = 8'h2C,
    REG_ERR_FLIT_TIMEOUT   = 8'h30,
    REG_ERR_CREDIT_TIMEOUT = 8'h34,
    REG_CAPTURE_INFO       = 8'h38,
    REG_CAPTURE_CYCLE      = 8'h3C,
    REG_CAPTURE_FLIT       = 8'h40,
    REG_CYCLE              = 8'h44
  } reg_offset_e;

  // Every counter the host reads, one per check for the errors.
  typedef struct packed {
    count_t                  flits;
    count_t                  frames;
    count_t                  credits;
    count_t [NUM_CHECKS-1:0] errors;
  } counters_t;

  // The first error since reset or the last capture clear.
  typedef struct packed {
    logic        valid;
    check_set_t  kinds;
    check_kind_e kind;
    cycle_t      stamp;
    count_t      flit;
    data_t       data;
  } capture_t;

  // Register layouts; the reserved fields read 0.
  typedef struct packed {
    logic [8:0] reserved_31_23;
    logic [6:0] frame_flits;
    logic [3:0] reserved_15_12;
    logic [3:0] seq_bits;
    logic [2:0] reserved_7_5;
    logic [4:0] credits;
  } config_word_t;

  typedef struct packed {
    logic [18:0] reserved_31_13;
    logic [4:0]  outstanding;
    logic [2:0]  reserved_7_5;
    logic [4:0]  held;
  } credit_model_word_t;

  typedef struct packed {
    logic        valid;
    logic [9:0]  reserved_30_21;
    check_set_t  kinds;
    logic [4:0]  reserved_15_11;
    check_kind_e kind;
    data_t       data;
  } capture_info_word_t;

  // A package is linted alone too, where nothing uses its constants; the
  // monitor's top and units use them.
  /* verilator lint_off UNUSEDPARAM */

  localparam word_t ID_VALUE = 32'h4C4D_0100;  // "LM", version 1.0

  // CLEAR's bits.
  localparam int unsigned CLEAR_COUNTERS_BIT = 0;
  localparam int unsigned CLEAR_CAPTURE_BIT = 1;

  // Every check raises the alarm after reset until the host masks it.
  localparam check_set_t MASK_RESET = '1;
  localparam check_set_t NO_CHECKS = '0;

  localparam count_t COUNT_MAX = '1;

  // Legal parameter ranges of glint_link_monitor, checked at elaboration.
  // The solver's credit range; the frame position and CONFIG's field hold
  // 64; the sequence number lies within a byte; the timeouts take the
  // solver's watchdog range.
  localparam int unsigned CREDITS_MIN = 1;
  localparam int unsigned CREDITS_MAX = 16;
  localparam int unsigned FRAME_FLITS_MIN = 1;
  localparam int unsigned FRAME_FLITS_MAX = 64;
  localparam int unsigned SEQ_BITS_MIN = 1;
  localparam int unsigned SEQ_BITS_MAX = DATA_W;
  localparam int unsigned TIMEOUT_CYCLES_MIN = 16;
  localparam int unsigned TIMEOUT_CYCLES_MAX = 16777216;

  /* verilator lint_on UNUSEDPARAM */

  // Width of a counter that holds 0..max_value.
  function automatic int unsigned link_count_width(input int unsigned max_value);
    return (max_value < 2) ? 1 : $clog2(max_value + 1);
  endfunction

  // Width of an index into depth entries (at least one bit).
  function automatic int unsigned link_index_width(input int unsigned depth);
    return (depth < 2) ? 1 : $clog2(depth);
  endfunction

  // The capture's kind: the lowest check of the cycle's set.
  function automatic check_kind_e link_lowest_kind(input check_set_t kinds);
    check_kind_e kind = CHECK_NO_CREDIT;
    for (int check = NUM_CHECKS - 1; check >= 0; check--) begin
      if (kinds[check]) begin
        kind = check_kind_e'(check);
      end
    end
    return kind;
  endfunction

endpackage
