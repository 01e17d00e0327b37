// glint_signature_pkg: parameter limits, code-bus and CRC types, CRC-32
// constants, the known-answer check string and the enums of the
// glint_signature_checker boot-time program-store signature checker.
package glint_signature_pkg;

  // The solver's code address is 15 bits wide, its PC 8 bits: the store the
  // checker reads has at most 256 bytes.
  localparam int unsigned CODE_ADDR_W = 15;
  localparam int unsigned READ_ADDR_W = 8;
  localparam int unsigned CODE_BYTE_W = 8;
  localparam int unsigned CRC_W = 32;

  typedef logic [CODE_BYTE_W-1:0] code_byte_t;
  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [CODE_ADDR_W-1:0] code_address_t;
  typedef logic [READ_ADDR_W-1:0] read_address_t;

  // One read request on the code bus, as the solver drives it.
  typedef struct packed {
    code_address_t address;
    logic          psen_n;
  } code_request_t;

  // A package is linted alone too, where nothing uses its constants; the
  // checker's top and units use them.
  /* verilator lint_off UNUSEDPARAM */

  // Legal range of STORE_BYTES, checked at elaboration: at least one byte,
  // at most what an 8-bit PC can address.
  localparam int unsigned STORE_BYTES_MIN = 1;
  localparam int unsigned STORE_BYTES_MAX = 2 ** READ_ADDR_W;

  // CRC-32 as Ethernet and zlib compute it (CRC-32/ISO-HDLC).
  localparam crc_t CRC_POLY = 32'hEDB8_8320;  // 04C11DB7h reflected
  localparam crc_t CRC_INIT = 32'hFFFF_FFFF;
  localparam crc_t CRC_XOR_OUT = 32'hFFFF_FFFF;
  // The engine keeps its register with the final XOR applied, as zlib
  // returns a running CRC, so the register of no byte at all is zero.
  localparam crc_t CRC_EMPTY = CRC_INIT ^ CRC_XOR_OUT;

  // The CRC catalogue's check string "123456789" and its CRC-32.
  localparam int unsigned KAT_LENGTH = 9;
  localparam int unsigned KAT_INDEX_W = 4;
  localparam code_byte_t KAT_CHAR_1 = 8'h31;
  localparam code_byte_t KAT_CHAR_2 = 8'h32;
  localparam code_byte_t KAT_CHAR_3 = 8'h33;
  localparam code_byte_t KAT_CHAR_4 = 8'h34;
  localparam code_byte_t KAT_CHAR_5 = 8'h35;
  localparam code_byte_t KAT_CHAR_6 = 8'h36;
  localparam code_byte_t KAT_CHAR_7 = 8'h37;
  localparam code_byte_t KAT_CHAR_8 = 8'h38;
  localparam code_byte_t KAT_CHAR_9 = 8'h39;
  // Byte j of the string at index j.
  localparam code_byte_t [KAT_LENGTH-1:0] KAT_STRING = {
    KAT_CHAR_9,
    KAT_CHAR_8,
    KAT_CHAR_7,
    KAT_CHAR_6,
    KAT_CHAR_5,
    KAT_CHAR_4,
    KAT_CHAR_3,
    KAT_CHAR_2,
    KAT_CHAR_1
  };
  localparam crc_t KAT_RESULT = 32'hCBF4_3926;

  /* verilator lint_on UNUSEDPARAM */

  // The boot sequence: known-answer test, its check, the store read, the
  // compare, then one of two states that only a reset leaves.
  typedef enum logic [2:0] {
    SEQ_KAT       = 3'd0,
    SEQ_KAT_CHECK = 3'd1,
    SEQ_READ      = 3'd2,
    SEQ_COMPARE   = 3'd3,
    SEQ_PASS      = 3'd4,
    SEQ_FAIL      = 3'd5
  } seq_state_e;

  // The decision of one cycle; at most one per check.
  typedef enum logic [1:0] {
    VERDICT_NONE     = 2'd0,
    VERDICT_PASS     = 2'd1,
    VERDICT_KAT      = 2'd2,
    VERDICT_MISMATCH = 2'd3
  } verdict_e;

  // Why the check failed, as cause_o shows it.
  typedef enum logic [1:0] {
    SIG_CAUSE_NONE     = 2'd0,
    SIG_CAUSE_KAT      = 2'd1,
    SIG_CAUSE_MISMATCH = 2'd2
  } signature_cause_e;

endpackage
