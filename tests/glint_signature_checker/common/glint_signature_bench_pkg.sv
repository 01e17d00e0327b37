// glint_signature_bench_pkg: what both benches of glint_signature_checker
// share: the bench's own CRC-32 (written from the catalogue's definition, not
// from the RTL), its known-answer vectors, store images and the route-scan
// program, and the benches' timing constants.
package glint_signature_bench_pkg;
  import glint_tb_pkg::glint_program;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned CLOCK_PERIOD = 2 * CLK_HALF;
  // Stimulus is applied this long after a clock edge, when every flop of the
  // edge has settled; samples are taken on the falling edge.
  localparam int unsigned DRIVE_DELAY = 2;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 200_000;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;
  localparam int unsigned IMAGE_BYTES = 256;
  // A whole store: the checker reads its first STORE_BYTES bytes.
  typedef bit [7:0] image_t[IMAGE_BYTES];

  // CRC-32 as Ethernet and zlib compute it (the catalogue's CRC-32/ISO-HDLC):
  // reflected polynomial, all-ones start, all-ones final XOR.
  localparam bit [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam bit [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam bit [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;
  localparam bit [31:0] CRC_CHECK = 32'hCBF4_3926;
  localparam string CRC_CHECK_STRING = "123456789";

  // The register after one more byte: the byte enters at the low end, one
  // bit step per data bit, least significant first.
  function automatic bit [31:0] crc_step(bit [31:0] register, bit [7:0] data);
    bit [31:0] next;
    next = register ^ {24'h0, data};
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      next = next[0] ? ((next >> 1) ^ CRC_POLY_REFLECTED) : (next >> 1);
    end
    return next;
  endfunction

  // The signature of the first count bytes of an image.
  function automatic bit [31:0] crc_of_image(image_t image, int unsigned count);
    bit [31:0] register;
    register = CRC_INIT;
    for (int unsigned addr = 0; addr < count; addr++) register = crc_step(register, image[addr]);
    return register ^ CRC_XOR_OUT;
  endfunction

  function automatic bit [31:0] crc_of_string(string text);
    bit [31:0] register;
    register = CRC_INIT;
    for (int index = 0; index < text.len(); index++) register = crc_step(register, text[index]);
    return register ^ CRC_XOR_OUT;
  endfunction

  // Store contents by kind: one byte everywhere, or byte n = n mod 256.
  typedef enum int {
    FILL_CONSTANT,
    FILL_RAMP
  } fill_kind_e;

  function automatic void fill_image(output image_t image, input fill_kind_e kind,
                                     input bit [7:0] value);
    foreach (image[addr]) image[addr] = (kind == FILL_RAMP) ? 8'(addr) : value;
  endfunction

  typedef struct {
    fill_kind_e  kind;
    bit [7:0]    value;
    int unsigned length;
    bit [31:0]   expected;
  } crc_vector_t;

  localparam int unsigned NUM_VECTORS = 18;

  // Expected values computed at bench-writing time with python3's
  // zlib.crc32 on bytes(length) (zeros), b'\xff' * length, bytes([v]) and
  // bytes(range(length)), and typed in; the empty input is 0 by definition.
  function automatic crc_vector_t known_vector(bit [4:0] index);
    crc_vector_t vectors[NUM_VECTORS];
    vectors[0]  = '{FILL_CONSTANT, 8'h00, 0, 32'h0000_0000};
    vectors[1]  = '{FILL_CONSTANT, 8'h00, 1, 32'hD202_EF8D};
    vectors[2]  = '{FILL_CONSTANT, 8'hFF, 1, 32'hFF00_0000};
    vectors[3]  = '{FILL_CONSTANT, 8'h01, 1, 32'hA505_DF1B};
    vectors[4]  = '{FILL_CONSTANT, 8'h80, 1, 32'h3FBA_6CAD};
    vectors[5]  = '{FILL_CONSTANT, 8'hA5, 1, 32'h74BE_B8EA};
    vectors[6]  = '{FILL_CONSTANT, 8'h5A, 1, 32'h59BC_5767};
    vectors[7]  = '{FILL_CONSTANT, 8'h00, 77, 32'h5B31_FCCC};
    vectors[8]  = '{FILL_CONSTANT, 8'hFF, 77, 32'h1B94_C9C5};
    vectors[9]  = '{FILL_RAMP, 8'h00, 77, 32'h5CFB_7E7E};
    vectors[10] = '{FILL_CONSTANT, 8'h00, 255, 32'hF485_16AC};
    vectors[11] = '{FILL_CONSTANT, 8'hFF, 255, 32'h73D9_2741};
    vectors[12] = '{FILL_RAMP, 8'h00, 255, 32'hD32F_9BA0};
    vectors[13] = '{FILL_CONSTANT, 8'h00, 256, 32'h0D96_8558};
    vectors[14] = '{FILL_CONSTANT, 8'hFF, 256, 32'hFEA8_A821};
    vectors[15] = '{FILL_RAMP, 8'h00, 256, 32'h2905_8C73};
    vectors[16] = '{FILL_CONSTANT, 8'hA5, 256, 32'hA072_5F1F};
    vectors[17] = '{FILL_RAMP, 8'h00, 1, 32'hD202_EF8D};
    return vectors[index];
  endfunction

  // The signature of the route-scan image of route_scan() over all 256
  // bytes (the rest of the store filled with A5h): its bytes were printed
  // once by a bench run and put through python3's zlib.crc32.
  localparam bit [31:0] ROUTE_SCAN_CRC_256 = 32'h179C_E18E;

  // Checks the bench's CRC against the catalogue's check value and every
  // known vector; returns one line per disagreement, none when all agree.
  function automatic void self_test(output string problems[$]);
    image_t image;
    crc_vector_t vector;
    bit [31:0] computed;
    problems.delete();
    computed = crc_of_string(CRC_CHECK_STRING);
    if (computed != CRC_CHECK) begin
      problems.push_back($sformatf(
                         "CRC of \"%s\" is %08h, the catalogue's check value is %08h",
                         CRC_CHECK_STRING,
                         computed,
                         CRC_CHECK
                         ));
    end
    for (int unsigned index = 0; index < NUM_VECTORS; index++) begin
      vector = known_vector(5'(index));
      fill_image(image, vector.kind, vector.value);
      computed = crc_of_image(image, vector.length);
      if (computed != vector.expected) begin
        problems.push_back($sformatf(
                           "CRC of vector %0d (%s %02h, %0d bytes) is %08h, expected %08h",
                           index,
                           vector.kind.name(),
                           vector.value,
                           vector.length,
                           computed,
                           vector.expected
                           ));
      end
    end
    computed = crc_of_image(route_scan_image(), IMAGE_BYTES);
    if (computed != ROUTE_SCAN_CRC_256) begin
      problems.push_back(
          $sformatf(
          "CRC of the route-scan image is %08h, expected %08h", computed, ROUTE_SCAN_CRC_256));
    end
  endfunction

  function automatic image_t route_scan_image();
    glint_program prog;
    prog = route_scan();
    return prog.image;
  endfunction

  // The register as the checker keeps it (its specification, "CRC
  // register"): CRC-32 of the bytes so far with the final XOR applied, so the
  // textbook state is its inverse.
  function automatic bit [31:0] register_step(bit [31:0] register, bit [7:0] data);
    return ~crc_step(~register, data);
  endfunction

  // Encodings of the specification (section "Unit interfaces",
  // glint_signature_pkg), typed in here rather than taken from the package.
  localparam bit [2:0] ST_KAT = 3'd0;
  localparam bit [2:0] ST_KAT_CHECK = 3'd1;
  localparam bit [2:0] ST_READ = 3'd2;
  localparam bit [2:0] ST_COMPARE = 3'd3;
  localparam bit [2:0] ST_PASS = 3'd4;
  localparam bit [2:0] ST_FAIL = 3'd5;
  localparam bit [1:0] VD_NONE = 2'd0;
  localparam bit [1:0] VD_PASS = 2'd1;
  localparam bit [1:0] VD_KAT = 2'd2;
  localparam bit [1:0] VD_MISMATCH = 2'd3;
  localparam bit [1:0] CAUSE_NONE = 2'd0;
  localparam bit [1:0] CAUSE_KAT = 2'd1;
  localparam bit [1:0] CAUSE_MISMATCH = 2'd2;
  localparam int unsigned KAT_BYTES = 9;
  localparam int unsigned KAT_LAST_INDEX = KAT_BYTES - 1;
  // The specification's figures (sections "Release cycle" and "Targets").
  localparam int unsigned RELEASE_OVERHEAD = 11;
  localparam int unsigned FIRST_READ_CYCLE = 10;
  localparam int unsigned KAT_FAIL_CYCLE = 10;
  localparam int unsigned RELEASE_TARGET_256 = 256 + 16;

  function automatic string state_name(bit [2:0] state);
    case (state)
      ST_KAT: return "KAT";
      ST_KAT_CHECK: return "KAT_CHECK";
      ST_READ: return "READ";
      ST_COMPARE: return "COMPARE";
      ST_PASS: return "PASS";
      ST_FAIL: return "FAIL";
      default: return $sformatf("illegal %0d", state);
    endcase
  endfunction

  // What the checker shows in one cycle, ports and observation nets, as the
  // model predicts it. The store's bus is given for the checker's own side;
  // with the select high the store sees the solver's bus instead.
  typedef struct {
    bit [2:0]  state;
    bit [3:0]  kat_index;
    bit [7:0]  kat_byte;
    bit        kat_select;
    bit        engine_step;
    bit        engine_init;
    bit [31:0] crc_value;
    bit [1:0]  verdict;
    bit [7:0]  read_address;
    bit        read_psen_n;
    bit        select;
    bit        solver_rst_n;
    bit        done;
    bit        pass;
    bit        fail_safe;
    bit [1:0]  cause;
    bit [31:0] signature;
  } sig_view_t;

  // The model belongs with the bench's CRC-32 and constants.
  /* verilator lint_off DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Cycle model of the checker, written from its specification (sections
  // "Sequence", "Known-answer test", "Store read", "Compare, pass and fail",
  // "Reset"): view() is the cycle's outputs, advance() the clock edge at its
  // end. A stuck register bit is modelled as the specification's fault
  // injection: every reader of the register sees the forced level.
  // ---------------------------------------------------------------------------
  class glint_signature_model;
    local int unsigned store_bytes;
    local bit [2:0] state;
    local bit [3:0] kat_index;
    local bit [31:0] crc_reg;
    local bit [7:0] read_address;
    local bit read_psen_n;
    local bit select;
    local bit release_q;
    local bit done;
    local bit pass;
    local bit fail_safe;
    local bit [1:0] cause;
    local bit [31:0] signature;
    local bit stuck_on;
    local bit [31:0] stuck_mask;
    local bit stuck_level;

    function new(int unsigned bytes);
      store_bytes = bytes;
      stuck_on = 1'b0;
      stuck_mask = '0;
      stuck_level = 1'b0;
      reset();
    endfunction

    function void reset();
      state = ST_KAT;
      kat_index = '0;
      crc_reg = '0;
      read_address = '0;
      read_psen_n = 1'b1;
      select = 1'b0;
      release_q = 1'b0;
      done = 1'b0;
      pass = 1'b0;
      fail_safe = 1'b0;
      cause = CAUSE_NONE;
      signature = '0;
    endfunction

    function void stick(int unsigned bit_index, bit level);
      stuck_on = 1'b1;
      stuck_mask = 32'h1 << bit_index;
      stuck_level = level;
    endfunction

    // A variable released from a force keeps the forced value until it is
    // next written.
    function void unstick();
      crc_reg  = seen_crc();
      stuck_on = 1'b0;
    endfunction

    function bit [31:0] seen_crc();
      if (!stuck_on) return crc_reg;
      return stuck_level ? (crc_reg | stuck_mask) : (crc_reg & ~stuck_mask);
    endfunction

    function bit [7:0] kat_char(bit [3:0] index);
      return 8'h31 + 8'(index);
    endfunction

    function bit [2:0] get_state();
      return state;
    endfunction

    function bit [7:0] get_read_address();
      return read_address;
    endfunction

    function sig_view_t view(bit [31:0] expected);
      sig_view_t v;
      bit [31:0] crc_seen;
      crc_seen = seen_crc();
      v.state = state;
      v.kat_index = kat_index;
      v.kat_byte = kat_char(kat_index);
      v.kat_select = state == ST_KAT;
      v.engine_step = state == ST_KAT || state == ST_READ;
      v.engine_init = state == ST_KAT_CHECK && crc_seen == CRC_CHECK;
      v.crc_value = crc_seen;
      v.verdict = VD_NONE;
      if (state == ST_KAT_CHECK && crc_seen != CRC_CHECK) v.verdict = VD_KAT;
      if (state == ST_COMPARE) v.verdict = (crc_seen == expected) ? VD_PASS : VD_MISMATCH;
      v.read_address = read_address;
      v.read_psen_n = read_psen_n;
      v.select = select;
      v.solver_rst_n = release_q;
      v.done = done;
      v.pass = pass;
      v.fail_safe = fail_safe;
      v.cause = cause;
      v.signature = signature;
      return v;
    endfunction

    // The edge at the end of the cycle; store_byte is S(read_address), the
    // byte the store holds there.
    function void advance(bit [31:0] expected, bit [7:0] store_byte);
      sig_view_t v;
      v = view(expected);
      case (state)
        ST_KAT: begin
          crc_reg = register_step(v.crc_value, v.kat_byte);
          if (kat_index == 4'(KAT_LAST_INDEX)) state = ST_KAT_CHECK;
          else kat_index = kat_index + 1;
        end
        ST_KAT_CHECK: begin
          if (v.engine_init) begin
            crc_reg = '0;
            state = ST_READ;
            read_address = '0;
            read_psen_n = 1'b0;
          end else begin
            state = ST_FAIL;
            done = 1'b1;
            fail_safe = 1'b1;
            cause = CAUSE_KAT;
            signature = v.crc_value;
          end
        end
        ST_READ: begin
          crc_reg = register_step(v.crc_value, store_byte);
          if (int'(read_address) == store_bytes - 1) begin
            state = ST_COMPARE;
            read_psen_n = 1'b1;
          end else begin
            read_address = read_address + 1;
          end
        end
        ST_COMPARE: begin
          done = 1'b1;
          signature = v.crc_value;
          if (v.verdict == VD_PASS) begin
            state = ST_PASS;
            pass = 1'b1;
            release_q = 1'b1;
            select = 1'b1;
          end else begin
            state = ST_FAIL;
            fail_safe = 1'b1;
            cause = CAUSE_MISMATCH;
          end
        end
        default: ;
      endcase
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

  // The route-locking scan of the solver's test plan (section "Top-level
  // tests", route_scan): pop track, point and request bytes, evaluate two
  // routes with ANL, ORL and XRL, push an aspect for each, count the scan.
  function automatic glint_program route_scan();
    glint_program prog;
    prog = new();
    prog.label("scan");
    prog.mov_a_rn(7);  // track circuits, 1 = clear
    prog.mov_rn_a(0);
    prog.mov_a_rn(7);  // point detection, 1 = normal
    prog.mov_rn_a(1);
    prog.mov_a_rn(7);  // route requests
    prog.mov_rn_a(2);
    // Route 1: requested, tracks clear, points normal.
    prog.mov_a_rn(0);
    prog.anl_a_rn(1);
    prog.anl_a_rn(2);
    prog.mov_rn_a(3);
    prog.jz("r1_stop");
    prog.mov_a_imm(8'h47);
    prog.orl_a_rn(3);
    prog.sjmp("r1_send");
    prog.label("r1_stop");
    prog.mov_a_imm(8'h52);
    prog.label("r1_send");
    prog.mov_rn_a(7);
    // Route 2: requested, tracks clear, points reverse.
    prog.mov_a_imm(8'hFF);
    prog.xrl_a_rn(1);
    prog.anl_a_rn(0);
    prog.anl_a_rn(2);
    prog.swap_a();
    prog.mov_rn_a(4);
    prog.jz("r2_stop");
    prog.clr_c();
    prog.addc_a_rn(4);
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(7);
    prog.sjmp("r2_done");
    prog.label("r2_stop");
    prog.setb_c();
    prog.addc_a_imm(8'h00);
    prog.xrl_a_rn(5);
    prog.mov_rn_a(7);
    prog.label("r2_done");
    prog.mov_rn_a(5);
    // Scan counter.
    prog.mov_a_rn(6);
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(6);
    prog.sjmp("scan");
    prog.resolve();
    return prog;
  endfunction

endpackage
