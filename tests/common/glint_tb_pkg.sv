// Shared testbench library of glint-solver: the program emitter, the
// instruction-set reference model, the random legal program generator and the
// seeded random stream of the BFMs. The model is written from the
// specification's instruction table alone and shares nothing with the RTL
// package.
package glint_tb_pkg;

  typedef enum int {
    STEP_RETIRED,
    STEP_WAIT_INPUT,
    STEP_ILLEGAL
  } glint_step_e;

  typedef struct {
    bit [7:0]    pc;
    bit [7:0]    next_pc;
    bit [7:0]    opcode;
    int unsigned num_bytes;
    bit [7:0]    acc;
    bit          carry;
    bit          zero;
    bit          popped;
    bit [7:0]    pop_data;
    bit          pushed;
    bit [7:0]    push_data;
    bit          is_branch;
    bit          taken;
  } glint_retire_t;

  // Encodings of the instruction table; a register form adds n to its base.
  localparam bit [7:0] TB_OP_MOV_A_IMM = 8'h74;
  localparam bit [7:0] TB_OP_ADDC_A_IMM = 8'h34;
  localparam bit [7:0] TB_OP_MOV_RN_A = 8'hF8;
  localparam bit [7:0] TB_OP_MOV_A_RN = 8'hE8;
  localparam bit [7:0] TB_OP_ADDC_A_RN = 8'h38;
  localparam bit [7:0] TB_OP_ORL_A_RN = 8'h48;
  localparam bit [7:0] TB_OP_ANL_A_RN = 8'h58;
  localparam bit [7:0] TB_OP_XRL_A_RN = 8'h68;
  localparam bit [7:0] TB_OP_SWAP_A = 8'hC4;
  localparam bit [7:0] TB_OP_CLR_C = 8'hC3;
  localparam bit [7:0] TB_OP_SETB_C = 8'hD3;
  localparam bit [7:0] TB_OP_SJMP = 8'h80;
  localparam bit [7:0] TB_OP_JZ = 8'h60;

  localparam int unsigned TB_STORE_BYTES = 256;
  localparam int unsigned TB_NUM_REGS = 8;
  localparam int unsigned TB_CHANNEL_REG = 7;  // R7 is the channel port
  localparam bit [7:0] TB_ILLEGAL_FILL = 8'hA5;
  localparam int TB_REL_MIN = -128;
  localparam int TB_REL_MAX = 127;
  localparam int unsigned TB_BRANCH_BYTES = 2;

  // The library's API puts its classes in this one package file.
  /* verilator lint_off DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Private random stream (xorshift32) for a BFM or a bench process. Its state
  // is an object of its owner, so a seed replays the stream in any simulator,
  // whatever other processes draw and in whatever order they run.
  // ---------------------------------------------------------------------------
  class glint_rng;
    localparam bit [31:0] SEED_MIX = 32'h9E37_79B9;

    local bit [31:0] state;

    function new(int unsigned seed);
      bit [31:0] mixed;
      // murmur3 finalizer: neighbouring seeds give unrelated streams
      mixed = seed ^ SEED_MIX;
      mixed = mixed ^ (mixed >> 16);
      mixed = mixed * 32'h85EB_CA6B;
      mixed = mixed ^ (mixed >> 13);
      mixed = mixed * 32'hC2B2_AE35;
      mixed = mixed ^ (mixed >> 16);
      state = (mixed == 32'h0) ? SEED_MIX : mixed;
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // lo..hi inclusive, uniform enough for test stimulus
    function int unsigned range(int unsigned lo, int unsigned hi);
      if (hi < lo) $fatal(1, "glint_rng: range %0d..%0d", lo, hi);
      if (hi - lo == 32'hFFFF_FFFF) return next();
      return lo + int'(next() % (hi - lo + 1));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Program emitter: one method per mnemonic writes the table's encoding at
  // the cursor. Label branches are patched by resolve(). A label's rel is its
  // address less the branch's opcode address + 2, taken as plain integers, as
  // an assembler does: forward is up, backward is down, and a distance
  // outside -128..+127 is an error. On the 8-bit PC every byte is reachable,
  // so a deliberate wrap past 00h or FFh is written with sjmp_rel / jz_rel.
  // ---------------------------------------------------------------------------
  class glint_program;
    // Read by users through object handles, which Verilator's usage
    // tracking does not follow for an unpacked array member.
    /* verilator lint_off UNUSEDSIGNAL */
    bit [7:0] image[256];
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned cursor;
    int unsigned num_one_byte;
    int unsigned num_two_byte;

    typedef struct {
      int unsigned opcode_addr;
      string       target;
    } fixup_t;

    local int unsigned label_table[string];
    local fixup_t      fixups              [$];
    // what the last try_resolve() could not patch, one line per branch
    string             resolve_errors      [$];

    function new(bit [7:0] fill = 8'hA5);
      foreach (image[i]) image[i] = fill;
      cursor = 0;
      num_one_byte = 0;
      num_two_byte = 0;
    endfunction

    function void org(int unsigned addr);
      if (addr >= TB_STORE_BYTES) $fatal(1, "glint_program: org %0d is outside the store", addr);
      cursor = addr;
    endfunction

    function void label(string name);
      if (label_table.exists(name)) $fatal(1, "glint_program: duplicate label '%s'", name);
      label_table[name] = cursor;
    endfunction

    function int unsigned label_addr(string name);
      if (!label_table.exists(name)) $fatal(1, "glint_program: undefined label '%s'", name);
      return label_table[name];
    endfunction

    function void raw(bit [7:0] value);
      image[cursor] = value;
      cursor = (cursor + 1) % TB_STORE_BYTES;
    endfunction

    local function void emit_one_byte(bit [7:0] opcode);
      raw(opcode);
      num_one_byte++;
    endfunction

    local function void emit_two_byte(bit [7:0] opcode, bit [7:0] operand);
      raw(opcode);
      raw(operand);
      num_two_byte++;
    endfunction

    local function bit [7:0] reg_opcode(bit [7:0] base, int unsigned reg_num);
      if (reg_num >= TB_NUM_REGS) $fatal(1, "glint_program: register R%0d does not exist", reg_num);
      return base + 8'(reg_num);
    endfunction

    function void mov_a_imm(bit [7:0] data);
      emit_two_byte(TB_OP_MOV_A_IMM, data);
    endfunction

    function void addc_a_imm(bit [7:0] data);
      emit_two_byte(TB_OP_ADDC_A_IMM, data);
    endfunction

    function void mov_rn_a(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_MOV_RN_A, reg_num));
    endfunction

    function void mov_a_rn(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_MOV_A_RN, reg_num));
    endfunction

    function void addc_a_rn(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_ADDC_A_RN, reg_num));
    endfunction

    function void orl_a_rn(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_ORL_A_RN, reg_num));
    endfunction

    function void anl_a_rn(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_ANL_A_RN, reg_num));
    endfunction

    function void xrl_a_rn(int unsigned reg_num);
      emit_one_byte(reg_opcode(TB_OP_XRL_A_RN, reg_num));
    endfunction

    function void swap_a();
      emit_one_byte(TB_OP_SWAP_A);
    endfunction

    function void clr_c();
      emit_one_byte(TB_OP_CLR_C);
    endfunction

    function void setb_c();
      emit_one_byte(TB_OP_SETB_C);
    endfunction

    local function void branch_to(bit [7:0] opcode, string target);
      fixup_t entry;
      entry.opcode_addr = cursor;
      entry.target = target;
      fixups.push_back(entry);
      emit_two_byte(opcode, 8'h00);
    endfunction

    function void sjmp(string target);
      branch_to(TB_OP_SJMP, target);
    endfunction

    function void jz(string target);
      branch_to(TB_OP_JZ, target);
    endfunction

    function void sjmp_rel(bit [7:0] rel);
      emit_two_byte(TB_OP_SJMP, rel);
    endfunction

    function void jz_rel(bit [7:0] rel);
      emit_two_byte(TB_OP_JZ, rel);
    endfunction

    // Patches every label branch it can and describes each one it cannot (an
    // undefined label, or a target out of reach) in resolve_errors; returns
    // how many could not be patched. Their rel bytes keep 00h.
    function int unsigned try_resolve();
      resolve_errors.delete();
      foreach (fixups[i]) begin
        int target_addr;
        int fall_through;
        int distance;
        if (!label_table.exists(fixups[i].target)) begin
          resolve_errors.push_back(
              $sformatf(
              "branch at %02h to undefined label '%s'", fixups[i].opcode_addr, fixups[i].target));
          continue;
        end
        target_addr = int'(label_table[fixups[i].target]);
        fall_through = int'(fixups[i].opcode_addr + TB_BRANCH_BYTES);
        distance = target_addr - fall_through;
        if (distance < TB_REL_MIN || distance > TB_REL_MAX) begin
          resolve_errors.push_back($sformatf(
                                   "branch at %02h to '%s' at %02h is %0d bytes away",
                                   fixups[i].opcode_addr,
                                   fixups[i].target,
                                   target_addr,
                                   distance
                                   ));
          continue;
        end
        image[(fixups[i].opcode_addr+1)%TB_STORE_BYTES] = 8'(distance);
      end
      return resolve_errors.size();
    endfunction

    function void resolve();
      if (try_resolve() != 0) begin
        foreach (resolve_errors[i]) $display("glint_program: %s", resolve_errors[i]);
        $fatal(1, "glint_program: %0d branches cannot be resolved", resolve_errors.size());
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Instruction-set reference model. No notion of time: step() executes the
  // instruction at PC, or reports why it cannot (no input flit for an R7
  // read, or an opcode outside the table) and then changes nothing.
  // ---------------------------------------------------------------------------
  class glint_ref_model;
    typedef enum int {
      KIND_MOV_A_IMM,
      KIND_ADDC_A_IMM,
      KIND_MOV_RN_A,
      KIND_MOV_A_RN,
      KIND_ADDC_A_RN,
      KIND_ORL_A_RN,
      KIND_ANL_A_RN,
      KIND_XRL_A_RN,
      KIND_SWAP_A,
      KIND_CLR_C,
      KIND_SETB_C,
      KIND_SJMP,
      KIND_JZ,
      KIND_ILLEGAL
    } kind_e;

    local bit [7:0] code[256];
    local bit [7:0] acc;
    local bit carry;
    local bit zero;
    local bit [7:0] regs[7];
    local bit [7:0] pc;
    local bit [7:0] input_q[$];

    function new();
      foreach (code[i]) code[i] = TB_ILLEGAL_FILL;
      reset();
    endfunction

    function void reset();
      acc   = 8'h00;
      carry = 1'b0;
      zero  = 1'b1;
      foreach (regs[i]) regs[i] = 8'h00;
      pc = 8'h00;
      input_q.delete();
    endfunction

    function void load(glint_program prog);
      load_image(prog.image);
    endfunction

    function void load_image(bit [7:0] image[256]);
      foreach (code[i]) code[i] = image[i];
    endfunction

    function void give_input(bit [7:0] flit);
      input_q.push_back(flit);
    endfunction

    function int unsigned inputs_pending();
      return input_q.size();
    endfunction

    // Register forms share the top five bits; the rest are exact values.
    local function kind_e decode(bit [7:0] opcode);
      case (opcode)
        TB_OP_MOV_A_IMM:  return KIND_MOV_A_IMM;
        TB_OP_ADDC_A_IMM: return KIND_ADDC_A_IMM;
        TB_OP_SWAP_A:     return KIND_SWAP_A;
        TB_OP_CLR_C:      return KIND_CLR_C;
        TB_OP_SETB_C:     return KIND_SETB_C;
        TB_OP_SJMP:       return KIND_SJMP;
        TB_OP_JZ:         return KIND_JZ;
        default:          ;
      endcase
      case (opcode[7:3])
        TB_OP_MOV_RN_A[7:3]:  return KIND_MOV_RN_A;
        TB_OP_MOV_A_RN[7:3]:  return KIND_MOV_A_RN;
        TB_OP_ADDC_A_RN[7:3]: return KIND_ADDC_A_RN;
        TB_OP_ORL_A_RN[7:3]:  return KIND_ORL_A_RN;
        TB_OP_ANL_A_RN[7:3]:  return KIND_ANL_A_RN;
        TB_OP_XRL_A_RN[7:3]:  return KIND_XRL_A_RN;
        default:              return KIND_ILLEGAL;
      endcase
    endfunction

    local function void write_acc(bit [7:0] value);
      acc  = value;
      zero = (value == 8'h00);
    endfunction

    function glint_step_e step(output glint_retire_t info);
      bit [7:0] opcode;
      bit [7:0] operand;
      int unsigned reg_num;
      kind_e kind;
      bit reads_reg;
      bit [7:0] source;
      bit [8:0] sum;

      opcode = code[pc];
      operand = code[8'(pc+8'd1)];
      reg_num = int'(opcode[2:0]);
      kind = decode(opcode);

      info = '{default: '0};
      info.pc = pc;
      info.opcode = opcode;

      if (kind == KIND_ILLEGAL) return STEP_ILLEGAL;

      reads_reg = kind inside {KIND_MOV_A_RN, KIND_ADDC_A_RN, KIND_ORL_A_RN,
                               KIND_ANL_A_RN, KIND_XRL_A_RN};
      source = operand;
      if (reads_reg) begin
        if (reg_num == TB_CHANNEL_REG) begin
          if (input_q.size() == 0) return STEP_WAIT_INPUT;
          source = input_q.pop_front();
          info.popped = 1'b1;
          info.pop_data = source;
        end else begin
          source = regs[reg_num];
        end
      end

      info.num_bytes = (kind inside {KIND_MOV_A_IMM, KIND_ADDC_A_IMM, KIND_SJMP, KIND_JZ}) ? 2 : 1;
      info.next_pc   = pc + 8'(info.num_bytes);

      case (kind)
        KIND_MOV_A_IMM, KIND_MOV_A_RN: write_acc(source);
        KIND_ADDC_A_IMM, KIND_ADDC_A_RN: begin
          sum   = {1'b0, acc} + {1'b0, source} + {8'h00, carry};
          carry = sum[8];
          write_acc(sum[7:0]);
        end
        KIND_ORL_A_RN: write_acc(acc | source);
        KIND_ANL_A_RN: write_acc(acc & source);
        KIND_XRL_A_RN: write_acc(acc ^ source);
        KIND_MOV_RN_A: begin
          if (reg_num == TB_CHANNEL_REG) begin
            info.pushed = 1'b1;
            info.push_data = acc;
          end else begin
            regs[reg_num] = acc;
          end
        end
        KIND_SWAP_A: write_acc({acc[3:0], acc[7:4]});
        KIND_CLR_C: carry = 1'b0;
        KIND_SETB_C: carry = 1'b1;
        KIND_SJMP, KIND_JZ: begin
          info.is_branch = 1'b1;
          info.taken = (kind == KIND_SJMP) || zero;
          if (info.taken) info.next_pc = pc + 8'd2 + operand;
        end
        default: ;
      endcase

      info.acc = acc;
      info.carry = carry;
      info.zero = zero;
      pc = info.next_pc;
      return STEP_RETIRED;
    endfunction

    function bit [7:0] get_pc();
      return pc;
    endfunction

    function bit [7:0] get_acc();
      return acc;
    endfunction

    function bit get_c();
      return carry;
    endfunction

    function bit get_z();
      return zero;
    endfunction

    function bit [7:0] get_r(int unsigned reg_num);
      if (reg_num >= TB_CHANNEL_REG) begin
        $fatal(1, "glint_ref_model: R%0d is not a storage register", reg_num);
      end
      return regs[reg_num];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Random legal program generator, on its own xorshift32 stream so that a
  // seed gives the same program in any simulator and any thread.
  //
  // Layout: blocks of 1..12 body instructions whose branches only go forward
  // inside the block, each closed by MOV R7,A and optionally by a backward
  // SJMP or JZ to the start of this or an earlier block; then SJMP 00h.
  // A loop therefore always contains a push, and between two pushes at most
  // one backward branch and one body retire: 13 instructions, 14 across the
  // closing SJMP, well inside the 48 promised.
  // ---------------------------------------------------------------------------
  class glint_prog_gen;
    localparam int unsigned MAX_BODY = 12;
    localparam int unsigned MAX_BLOCK_BYTES = 2 * MAX_BODY + 1 + TB_BRANCH_BYTES;
    localparam int unsigned BACK_BRANCH_PERCENT = 40;
    localparam int unsigned BACK_SJMP_PERCENT = 20;
    localparam int unsigned CHANNEL_REG_PERCENT = 30;
    localparam bit [31:0] SEED_MIX = 32'h9E37_79B9;

    typedef enum int {
      GEN_MOV_A_IMM,
      GEN_ADDC_A_IMM,
      GEN_MOV_RN_A,
      GEN_MOV_A_RN,
      GEN_ADDC_A_RN,
      GEN_ORL_A_RN,
      GEN_ANL_A_RN,
      GEN_XRL_A_RN,
      GEN_SWAP_A,
      GEN_CLR_C,
      GEN_SETB_C,
      GEN_SJMP,
      GEN_JZ,
      GEN_NUM_KINDS
    } gen_kind_e;

    local bit [31:0] rng_state;
    local int unsigned kind_weight[GEN_NUM_KINDS];
    local static int unsigned call_count = 0;

    function new(int unsigned seed);
      bit [31:0] mixed;
      // murmur3 finalizer: neighbouring seeds give unrelated streams
      mixed = seed ^ SEED_MIX;
      mixed = mixed ^ (mixed >> 16);
      mixed = mixed * 32'h85EB_CA6B;
      mixed = mixed ^ (mixed >> 13);
      mixed = mixed * 32'hC2B2_AE35;
      mixed = mixed ^ (mixed >> 16);
      rng_state = (mixed == 32'h0) ? SEED_MIX : mixed;
      kind_weight[GEN_MOV_A_IMM] = 8;
      kind_weight[GEN_ADDC_A_IMM] = 7;
      kind_weight[GEN_MOV_RN_A] = 10;
      kind_weight[GEN_MOV_A_RN] = 10;
      kind_weight[GEN_ADDC_A_RN] = 8;
      kind_weight[GEN_ORL_A_RN] = 7;
      kind_weight[GEN_ANL_A_RN] = 7;
      kind_weight[GEN_XRL_A_RN] = 7;
      kind_weight[GEN_SWAP_A] = 4;
      kind_weight[GEN_CLR_C] = 4;
      kind_weight[GEN_SETB_C] = 4;
      kind_weight[GEN_SJMP] = 3;
      kind_weight[GEN_JZ] = 6;
    endfunction

    local function bit [31:0] next_random();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 17);
      rng_state = rng_state ^ (rng_state << 5);
      return rng_state;
    endfunction

    // Uniform enough for test stimulus: lo..hi inclusive.
    local function int unsigned pick(int unsigned lo, int unsigned hi);
      return lo + int'(next_random() % (hi - lo + 1));
    endfunction

    local function bit chance(int unsigned percent);
      return pick(0, 99) < percent;
    endfunction

    local function gen_kind_e pick_kind();
      int unsigned total;
      int unsigned draw;
      total = 0;
      foreach (kind_weight[k]) total += kind_weight[k];
      draw = pick(0, total - 1);
      foreach (kind_weight[k]) begin
        if (draw < kind_weight[k]) return gen_kind_e'(k);
        draw -= kind_weight[k];
      end
      return GEN_SWAP_A;
    endfunction

    local function int unsigned pick_reg();
      if (chance(CHANNEL_REG_PERCENT)) return TB_CHANNEL_REG;
      return pick(0, TB_CHANNEL_REG - 1);
    endfunction

    // Corner values appear often so that Z, carry out and JZ both ways occur.
    local function bit [7:0] pick_data();
      int unsigned draw;
      draw = pick(0, 99);
      if (draw < 25) return 8'h00;
      if (draw < 35) return 8'hFF;
      if (draw < 45) return 8'h01;
      return 8'(next_random());
    endfunction

    local function string slot_label(string prefix, int unsigned block, int unsigned slot);
      return $sformatf("%sb%0d_s%0d", prefix, block, slot);
    endfunction

    function void generate_program(glint_program prog, int unsigned num_instr);
      string prefix;
      int unsigned block_start[$];
      int unsigned block;
      int unsigned instr_count;

      prefix = $sformatf("__gen%0d_", call_count);
      call_count++;
      prog.org(0);
      block = 0;
      instr_count = 0;

      // Each block is emitted only if a worst-case block and the closing
      // SJMP still fit, so the program never wraps the store.
      do begin
        int unsigned body_len;
        body_len = pick(1, MAX_BODY);
        block_start.push_back(prog.cursor);
        for (int unsigned slot = 0; slot < body_len; slot++) begin
          gen_kind_e kind;
          prog.label(slot_label(prefix, block, slot));
          kind = pick_kind();
          case (kind)
            GEN_MOV_A_IMM: prog.mov_a_imm(pick_data());
            GEN_ADDC_A_IMM: prog.addc_a_imm(pick_data());
            GEN_MOV_RN_A: prog.mov_rn_a(pick_reg());
            GEN_MOV_A_RN: prog.mov_a_rn(pick_reg());
            GEN_ADDC_A_RN: prog.addc_a_rn(pick_reg());
            GEN_ORL_A_RN: prog.orl_a_rn(pick_reg());
            GEN_ANL_A_RN: prog.anl_a_rn(pick_reg());
            GEN_XRL_A_RN: prog.xrl_a_rn(pick_reg());
            GEN_SWAP_A: prog.swap_a();
            GEN_CLR_C: prog.clr_c();
            GEN_SETB_C: prog.setb_c();
            // forward only, to a later slot of this block or to its push
            GEN_SJMP: prog.sjmp(slot_label(prefix, block, pick(slot + 1, body_len)));
            default: prog.jz(slot_label(prefix, block, pick(slot + 1, body_len)));
          endcase
          instr_count++;
        end
        prog.label(slot_label(prefix, block, body_len));
        prog.mov_rn_a(TB_CHANNEL_REG);
        instr_count++;

        if (chance(BACK_BRANCH_PERCENT)) begin
          int lowest_target;
          int unsigned first_eligible;
          int unsigned target_block;
          // keep the backward distance a true negative rel
          lowest_target  = int'(prog.cursor + TB_BRANCH_BYTES) + TB_REL_MIN;
          first_eligible = block;
          while (first_eligible > 0 && int'(block_start[first_eligible-1]) >= lowest_target)
          first_eligible--;
          target_block = pick(first_eligible, block);
          if (chance(BACK_SJMP_PERCENT)) prog.sjmp(slot_label(prefix, target_block, 0));
          else prog.jz(slot_label(prefix, target_block, 0));
          instr_count++;
        end
        block++;
      end while (instr_count < num_instr &&
                 prog.cursor + MAX_BLOCK_BYTES + TB_BRANCH_BYTES <= TB_STORE_BYTES);

      // back to 00h, forward past FFh when 00h is beyond a backward rel
      prog.sjmp_rel(8'(TB_STORE_BYTES - (prog.cursor + TB_BRANCH_BYTES)));
      prog.resolve();
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

  // ---------------------------------------------------------------------------
  // Scan programs that several benches run
  // ---------------------------------------------------------------------------

  typedef int unsigned glint_addr_q_t[$];

  // The route-locking scan of the solver's test plan (section "Top-level
  // tests", route_scan), emitted at the cursor and resolved: pop track, point
  // and request bytes, evaluate two routes with ANL, ORL and XRL, push an
  // aspect for each, count the scan in R6, SJMP back. Returns the opcode
  // addresses that every pass reaches, each after an instruction that does
  // not touch R7 and so never stalls.
  function automatic glint_addr_q_t emit_route_scan(glint_program prog);
    glint_addr_q_t steady_addrs;
    prog.label("scan");
    prog.mov_a_rn(7);  // track circuits, 1 = clear
    prog.mov_rn_a(0);
    steady_addrs.push_back(prog.cursor);
    prog.mov_a_rn(7);  // point detection, 1 = normal
    prog.mov_rn_a(1);
    steady_addrs.push_back(prog.cursor);
    prog.mov_a_rn(7);  // route requests
    prog.mov_rn_a(2);
    // Route 1: requested, tracks clear, points normal.
    steady_addrs.push_back(prog.cursor);
    prog.mov_a_rn(0);
    steady_addrs.push_back(prog.cursor);
    prog.anl_a_rn(1);
    steady_addrs.push_back(prog.cursor);
    prog.anl_a_rn(2);
    steady_addrs.push_back(prog.cursor);
    prog.mov_rn_a(3);
    steady_addrs.push_back(prog.cursor);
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
    steady_addrs.push_back(prog.cursor);
    prog.xrl_a_rn(1);
    steady_addrs.push_back(prog.cursor);
    prog.anl_a_rn(0);
    steady_addrs.push_back(prog.cursor);
    prog.anl_a_rn(2);
    steady_addrs.push_back(prog.cursor);
    prog.swap_a();
    steady_addrs.push_back(prog.cursor);
    prog.mov_rn_a(4);
    steady_addrs.push_back(prog.cursor);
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
    steady_addrs.push_back(prog.cursor);
    prog.mov_a_rn(6);
    steady_addrs.push_back(prog.cursor);
    prog.addc_a_imm(8'h01);
    steady_addrs.push_back(prog.cursor);
    prog.mov_rn_a(6);
    steady_addrs.push_back(prog.cursor);
    prog.sjmp("scan");
    prog.resolve();
    return steady_addrs;
  endfunction

  // The scan of the companions' system benches that can be sent to a trip,
  // emitted at the cursor and resolved: two status bytes and a request byte
  // in, one command byte out (the request ORed onto tracks and points ANDed,
  // XORed with command_mask). trip_byte in the point slot sends it to the
  // illegal opcode after the loop.
  function automatic void emit_trip_scan(glint_program prog, bit [7:0] trip_byte,
                                         bit [7:0] command_mask);
    prog.mov_a_imm(trip_byte);
    prog.mov_rn_a(2);
    prog.mov_a_imm(command_mask);
    prog.mov_rn_a(3);
    prog.label("scan");
    prog.mov_a_rn(7);  // track circuits, 1 = clear
    prog.mov_rn_a(0);
    prog.mov_a_rn(7);  // point detection, 1 = in position
    prog.mov_rn_a(1);
    prog.xrl_a_rn(2);  // the trip byte sends the scan to the illegal opcode
    prog.jz("trap");
    prog.mov_a_rn(0);
    prog.anl_a_rn(1);  // tracks clear and points in position
    prog.mov_rn_a(4);
    prog.mov_a_rn(7);  // route requests
    prog.orl_a_rn(4);
    prog.xrl_a_rn(3);
    prog.mov_rn_a(7);  // the command byte
    prog.sjmp("scan");
    prog.label("trap");
    prog.raw(TB_ILLEGAL_FILL);
    prog.resolve();
  endfunction

endpackage
