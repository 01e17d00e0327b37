// glint_event_model_pkg: the bench's cycle model of the event recorder,
// written from its specification (slots, events, time, order within a cycle,
// collision queue, circular buffer, freeze, readout, interrupt, register
// map). Given every cycle's channel, freeze and APB inputs it predicts every
// port, every observation net and so every word the host reads.
package glint_event_model_pkg;

  // The specification's encodings and figures, typed in.
  localparam int unsigned KIND_NONE = 0;
  localparam int unsigned KIND_INITIAL = 1;
  localparam int unsigned KIND_CHANGE = 2;
  localparam int unsigned KIND_WRAP = 3;
  localparam int unsigned KIND_FREEZE = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam bit [31:0] ID_VALUE = 32'h4552_0100;
  localparam bit [15:0] LOST_MAX = 16'hFFFF;

  localparam bit [7:0] ADDR_ID = 8'h00;
  localparam bit [7:0] ADDR_CONFIG = 8'h04;
  localparam bit [7:0] ADDR_TICK = 8'h08;
  localparam bit [7:0] ADDR_STATUS = 8'h0C;
  localparam bit [7:0] ADDR_LOST = 8'h10;
  localparam bit [7:0] ADDR_TIME = 8'h14;
  localparam bit [7:0] ADDR_EVENT_LO = 8'h18;
  localparam bit [7:0] ADDR_EVENT_HI = 8'h1C;
  localparam bit [7:0] ADDR_IRQ_ENABLE = 8'h20;
  localparam bit [7:0] ADDR_IRQ_STATUS = 8'h24;
  localparam bit [7:0] ADDR_IRQ_THRESHOLD = 8'h28;
  localparam bit [7:0] ADDR_LAST = ADDR_IRQ_THRESHOLD;

  localparam int unsigned IRQ_THRESHOLD_BIT = 0;
  localparam int unsigned IRQ_FULL_BIT = 1;
  localparam int unsigned IRQ_FROZEN_BIT = 2;

  // One event with the cycle that caused it (the bench's record, not stored).
  typedef struct {
    bit [63:0]   word;
    int unsigned cause;
  } entry_t;

  function automatic bit [63:0] make_event(bit [3:0] kind, bit [7:0] slot, bit [7:0] old_byte,
                                           bit [7:0] new_byte, bit [31:0] stamp);
    return {kind, 4'h0, slot, old_byte, new_byte, stamp};
  endfunction

  function automatic int unsigned kind_of(bit [3:0] kind);
    return 32'(kind);
  endfunction

  // The model's class belongs with its package. Its members are read by the
  // benches through object handles, which Verilator's usage tracking does
  // not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class glint_event_model;
    int unsigned num_slots;
    int unsigned tick_cycles;
    int unsigned depth;
    int unsigned time_bits;

    // Cycle since the latest reset release (0 in cycle 0).
    int unsigned cycle;
    // slots and shadow table
    int unsigned slot;
    bit [7:0] shadow[64];
    bit shadow_valid[64];
    // time
    int unsigned prescaler;
    bit [31:0] time_now;
    bit wrap_pending;
    // builder
    bit frozen;
    entry_t queue[$];
    // buffer
    entry_t mem[256];
    int unsigned wptr;
    int unsigned rptr;
    int unsigned count;
    bit [15:0] lost;
    bit snap_valid;
    bit snap_stale;
    entry_t snap;
    // registers and interrupt
    bit [2:0] irq_enable;
    bit [2:0] irq_status;
    bit [8:0] irq_threshold;
    bit threshold_hist;
    int unsigned count_prev;
    bit irq;
    // APB output flops
    bit pready;
    bit pslverr;
    bit [31:0] prdata;

    // What the latest edge did, for the bench's checks and cover points.
    bit last_pop;
    bit last_overwrite;
    bit last_pop_race;  // a pop at the edge of a write on a full buffer
    bit last_stale_read;  // EVENT_HI returned a snapshot made stale by an overwrite
    bit last_hi_read;
    bit last_hi_empty;  // EVENT_HI without snapshot or with the empty word
    int unsigned last_drops;
    int unsigned last_candidates;
    bit last_freeze_strobe;
    bit last_wrap_accepted;
    bit last_apb_error;
    entry_t last_returned;  // the event a read pair returned (whole)
    bit last_returned_valid;

    // Totals since construction.
    int unsigned total_writes;
    int unsigned total_pops;
    int unsigned total_drops;
    int unsigned total_overwrites;
    int unsigned total_wraps;
    int unsigned total_races;
    int unsigned total_stale;

    function new(int unsigned slots, int unsigned tick, int unsigned events, int unsigned bits);
      num_slots = slots;
      tick_cycles = tick;
      depth = events;
      time_bits = bits;
      total_writes = 0;
      total_pops = 0;
      total_drops = 0;
      total_overwrites = 0;
      total_wraps = 0;
      total_races = 0;
      total_stale = 0;
      reset();
    endfunction

    function void reset();
      cycle = 0;
      slot  = 0;
      foreach (shadow_valid[i]) shadow_valid[i] = 1'b0;
      prescaler = 0;
      time_now = 0;
      wrap_pending = 1'b0;
      frozen = 1'b0;
      queue.delete();
      wptr = 0;
      rptr = 0;
      count = 0;
      lost = 0;
      snap_valid = 1'b0;
      snap_stale = 1'b0;
      irq_enable = 0;
      irq_status = 0;
      irq_threshold = 0;
      threshold_hist = 1'b0;
      count_prev = 0;
      irq = 1'b0;
      pready = 1'b0;
      pslverr = 1'b0;
      prdata = 0;
      clear_last();
    endfunction

    function void clear_last();
      last_pop = 0;
      last_overwrite = 0;
      last_pop_race = 0;
      last_stale_read = 0;
      last_hi_read = 0;
      last_hi_empty = 0;
      last_drops = 0;
      last_candidates = 0;
      last_freeze_strobe = 0;
      last_wrap_accepted = 0;
      last_apb_error = 0;
      last_returned_valid = 0;
    endfunction

    function bit [31:0] time_max();
      return (time_bits >= 32) ? 32'hFFFF_FFFF : ((32'h1 << time_bits) - 1);
    endfunction

    // TIME of cycle c from the specification's formula (independent of the
    // model's own prescaler, for the exact-timestamp check).
    function bit [31:0] time_of_cycle(int unsigned c);
      return 32'((c / tick_cycles) & time_max());
    endfunction

    function bit full();
      return count == depth;
    endfunction

    function bit write_now();
      return queue.size() != 0;
    endfunction

    function bit [63:0] head_word();
      return queue.size() != 0 ? queue[0].word : 64'h0;
    endfunction

    function int unsigned queue_count();
      return queue.size();
    endfunction

    function bit [31:0] status_word();
      return 32'(count) | (32'(full()) << 16) | (32'(frozen) << 17) |
          (32'(queue.size() != 0) << 18);
    endfunction

    // Error of an aligned access: unmapped word or a write to an RO one.
    function bit access_error(bit [7:0] addr, bit write);
      if (addr > ADDR_LAST) return 1'b1;
      if (write && addr < ADDR_IRQ_ENABLE) return 1'b1;
      return 1'b0;
    endfunction

    function bit [31:0] read_value(bit [7:0] addr);
      case (addr)
        ADDR_ID: return ID_VALUE;
        ADDR_CONFIG: return 32'(depth) | (32'(num_slots) << 16) | (32'(time_bits) << 24);
        ADDR_TICK: return 32'(tick_cycles);
        ADDR_STATUS: return status_word();
        ADDR_LOST: return 32'(lost);
        ADDR_TIME: return time_now;
        ADDR_EVENT_LO: return count != 0 ? mem[rptr].word[31:0] : 32'h0;
        ADDR_EVENT_HI: return snap_valid ? snap.word[63:32] : 32'h0;
        ADDR_IRQ_ENABLE: return 32'(irq_enable);
        ADDR_IRQ_STATUS: return 32'(irq_status);
        ADDR_IRQ_THRESHOLD: return 32'(irq_threshold);
        default: return 32'h0;
      endcase
    endfunction

    // The clock edge that ends the current cycle, with that cycle's inputs.
    function void step(bit ch_valid, bit [7:0] ch_data, bit freeze, bit psel, bit penable,
                       bit pwrite, bit [7:0] paddr, bit [31:0] pwdata);
      entry_t cands[$];
      entry_t cand;
      bit setup, misaligned, err, req_ok;
      bit lo_read, hi_read, w1c, enable_write, threshold_write;
      bit out, pop, overwrite, freeze_strobe, threshold_now;
      bit [2:0] strobes, status_next, enable_next;
      bit [31:0] value;
      entry_t head;
      int unsigned entries, drops;
      int unsigned lost_sum;
      int unsigned count_t;

      clear_last();
      count_t = count;
      // APB setup cycle: the register file acts at its end.
      setup = psel && !penable;
      misaligned = paddr[1:0] != 2'b00;
      err = setup && !misaligned && access_error(paddr, pwrite);
      req_ok = setup && !misaligned && !err;
      lo_read = req_ok && !pwrite && paddr == ADDR_EVENT_LO;
      hi_read = req_ok && !pwrite && paddr == ADDR_EVENT_HI;
      w1c = req_ok && pwrite && paddr == ADDR_IRQ_STATUS;
      enable_write = req_ok && pwrite && paddr == ADDR_IRQ_ENABLE;
      threshold_write = req_ok && pwrite && paddr == ADDR_IRQ_THRESHOLD;
      value = read_value(paddr);
      last_apb_error = setup && (misaligned || err);

      // Candidates in the order WRAP, flit event, FREEZE.
      freeze_strobe = freeze && !frozen;
      if (!frozen) begin
        if (wrap_pending) begin
          cand.word  = make_event(4'(KIND_WRAP), 8'h00, 8'h00, 8'h00, 32'h0);
          cand.cause = cycle;
          cands.push_back(cand);
        end
        if (ch_valid) begin
          if (!shadow_valid[slot]) begin
            cand.word  = make_event(4'(KIND_INITIAL), 8'(slot), 8'h00, ch_data, time_now);
            cand.cause = cycle;
            cands.push_back(cand);
          end else if (shadow[slot] != ch_data) begin
            cand.word  = make_event(4'(KIND_CHANGE), 8'(slot), shadow[slot], ch_data, time_now);
            cand.cause = cycle;
            cands.push_back(cand);
          end
        end
        if (freeze_strobe) begin
          cand.word  = make_event(4'(KIND_FREEZE), 8'h00, 8'h00, 8'h00, time_now);
          cand.cause = cycle;
          cands.push_back(cand);
        end
      end
      last_candidates = cands.size();
      last_freeze_strobe = freeze_strobe;
      // The shadow follows the channel, event or not, frozen or not.
      if (ch_valid) begin
        shadow[slot] = ch_data;
        shadow_valid[slot] = 1'b1;
        slot = (slot + 1) % num_slots;
      end

      // Collision queue: the head leaves, the candidates are accepted in turn.
      out = queue.size() != 0;
      if (out) head = queue.pop_front();
      entries = queue.size();
      drops   = 0;
      foreach (cands[i]) begin
        if (kind_of(cands[i].word[63:60]) == KIND_FREEZE || entries + 1 <= QUEUE_DEPTH - 1) begin
          queue.push_back(cands[i]);
          entries++;
          if (kind_of(cands[i].word[63:60]) == KIND_WRAP) last_wrap_accepted = 1'b1;
        end else begin
          drops++;
        end
      end

      // Buffer.
      pop = hi_read && snap_valid && kind_of(snap.word[63:60]) != KIND_NONE && !snap_stale;
      overwrite = (count == depth) && out && !pop;
      if (hi_read) begin
        last_hi_read  = 1'b1;
        last_hi_empty = !snap_valid || kind_of(snap.word[63:60]) == KIND_NONE;
        if (snap_valid && kind_of(snap.word[63:60]) != KIND_NONE) begin
          last_returned = snap;
          last_returned_valid = 1'b1;
          last_stale_read = snap_stale;
          if (snap_stale) total_stale++;
        end
      end
      if (pop && out && count == depth) begin
        last_pop_race = 1'b1;
        total_races++;
      end
      // The snapshot is taken from the oldest event before this edge.
      if (lo_read) begin
        snap_valid = 1'b1;
        snap_stale = overwrite;
        if (count != 0) snap = mem[rptr];
        else begin
          snap.word  = 64'h0;
          snap.cause = 0;
        end
      end else if (hi_read) begin
        snap_valid = 1'b0;
        snap_stale = 1'b0;
      end else if (snap_valid && overwrite) begin
        snap_stale = 1'b1;
      end
      if (out) begin
        mem[wptr] = head;
        wptr = (wptr + 1) % depth;
        total_writes++;
      end
      if (overwrite) begin
        rptr = (rptr + 1) % depth;
        total_overwrites++;
      end else begin
        if (pop) rptr = (rptr + 1) % depth;
        count = count + int'(out) - int'(pop);
      end
      if (pop) total_pops++;
      lost_sum = int'(lost) + drops + int'(overwrite);
      lost = (lost_sum > LOST_MAX) ? LOST_MAX : 16'(lost_sum);
      total_drops += drops;
      last_drops = drops;
      last_pop = pop;
      last_overwrite = overwrite;

      // Interrupt: strobes of this cycle (COUNT and the threshold as they
      // were in it), W1C with the strobe winning, the irq flop.
      threshold_now = count_t > int'(irq_threshold);
      strobes = 3'b000;
      strobes[IRQ_THRESHOLD_BIT] = threshold_now && !threshold_hist;
      strobes[IRQ_FULL_BIT] = count_t == depth && count_prev < depth;
      strobes[IRQ_FROZEN_BIT] = freeze_strobe;
      threshold_hist = threshold_now;
      count_prev = count_t;
      status_next = (irq_status & ~(w1c ? pwdata[2:0] : 3'b000)) | strobes;
      enable_next = enable_write ? pwdata[2:0] : irq_enable;
      irq_status = status_next;
      irq_enable = enable_next;
      if (threshold_write) irq_threshold = pwdata[8:0];
      irq = |(irq_status & irq_enable);

      // Time: the WRAP cause cycle is the one after TIME steps from its top.
      wrap_pending = (prescaler == tick_cycles - 1) && (time_now == time_max());
      if (prescaler == tick_cycles - 1) begin
        prescaler = 0;
        time_now  = (time_now == time_max()) ? 32'h0 : time_now + 1;
      end else begin
        prescaler++;
      end
      if (wrap_pending) total_wraps++;

      frozen  = frozen || freeze;

      // APB output flops.
      pready  = setup;
      pslverr = setup && (misaligned || err);
      if (setup) prdata = (!misaligned && !err && !pwrite) ? value : 32'h0;

      cycle++;
    endfunction

  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
