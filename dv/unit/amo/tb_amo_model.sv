// Atomics unit reference model

package tb_amo_model_pkg;
  import csl_pkg::*;

  // Everything the model sees of the unit in one cycle
  typedef struct {
    logic rst_n;
    logic dispatch_valid;
    csl_dispatch_t dispatch;
    lq_id_t [DISPATCH_WIDTH-1:0] dispatch_lq_id;
    sq_id_t [DISPATCH_WIDTH-1:0] dispatch_sq_id;
    amo_id_t [DISPATCH_WIDTH-1:0] dispatch_amo_id;
    logic dispatch_ready;
    csl_e3_t [SLICES-1:0] e3;
    csl_e4_t [SLICES-1:0] e4;
    logic [SLICES-1:0] load_ok;
    logic walk_done_valid;
    walk_id_t walk_done_id;
    logic walk_done_fault;
    logic walk_done_access;
    csl_complete_slot_t [SLICES-1:0] load_complete;
    logic [SLICES-1:0] load_complete_taken;
    csl_complete_slot_t [SLICES-1:0] store_complete;
    logic [SLICES-1:0] store_complete_taken;
    logic [SLICES-1:0] e3_amo;
    logic [SLICES-1:0] issue_store;
    lq_id_t [SLICES-1:0] issue_lq_id;
    sq_id_t [SLICES-1:0] issue_sq_id;
    logic [SLICES-1:0] issue_atomic;
    logic go;
    rob_id_t go_rob_id;
    logic flush_valid;
    csl_flush_t flush;
    sq_id_t visible_sq_id;
    logic drain_acked;
    logic write_ack;
    logic write_ack_taken;
    logic barrier_valid;
    logic barrier_ready;
    line_t mshr_query_line;
    logic mshr_line_open;
    logic read_block_valid;
    line_t read_block_line;
    logic probe_ack;
    line_t probe_ack_line;
    logic ack_hold;
    line_t ack_hold_line;
    logic [SLICES-1:0] fill_seen;
    logic [SLICES-1:0][SET_W-1:0] fill_set;
    csl_bank_map_e bank_map;
    logic inval_valid;
    logic inval_ready;
    csl_probe_t inval;
    logic inval_done;
    logic snoop_valid;
    line_t snoop_line;
    logic order_hold_valid;
    lq_id_t order_hold_lq_id;
    logic l2_req_valid;
    logic l2_req_ready;
    csl_l2_req_t l2_req;
    logic amo_rsp_valid;
    csl_l2_rsp_t amo_rsp;
    logic sc_done_valid;
    sq_id_t sc_done_sq_id;
    logic sc_done_success;
    logic redispatch_valid;
    logic redispatch_ready;
    csl_redispatch_t redispatch;
    logic complete_valid;
    logic complete_ready;
    csl_complete_slot_t complete;
  } amo_ports_t;

  // One LR, SC, AMO or fence from dispatch to completion
  class amo_record;
    mem_op_e op;
    mem_size_e size;
    bit aq;
    bit rl;
    amo_op_e amo_op;
    logic [3:0] pred;
    logic [3:0] succ;
    rob_id_t rob;
    lq_id_t lq;
    sq_id_t sq;
    amo_id_t id;
    int dispatch_cycle;
    bit after_fence_flush;

    // Address and data from E3
    bit has_address;
    va_t va;
    pa_t pa;
    logic [GRANULE_BYTES-1:0][7:0] data;
    bit misaligned;
    bit tlb_fault;
    logic [CAUSE_W-1:0] tlb_cause;
    bit tlb_miss;

    // Walk of an AMO that missed, and its fault
    bit walk_pending;
    walk_id_t walk_id;
    bit walk_failed;
    logic [CAUSE_W-1:0] walk_cause;

    // Completions of the LQ and STB2, taken over by the unit
    bit unit_completed;
    int unit_complete_cycle;
    bit unit_exception;
    logic [CAUSE_W-1:0] unit_cause;
    logic [XLEN-1:0] unit_tval;

    // Execution as seen at the ports
    int read_cycle;
    logic [XLEN-1:0] read_value;
    int go_cycle;
    int left_cycle;
    int acked_cycle;
    int barriers;
    int barrier_cycle;
    int barrier_stalls;
    logic [3:0] aliases_done;
    int invals;
    int inval_dones;
    int first_inval_cycle;
    bit mshr_waited;
    int amo_request_cycle;
    bit amo_response;
    logic [XLEN-1:0] amo_old;
    bit amo_error;
    bit sc_decided;
    bit sc_success;
    int sc_decide_cycle;
    int write_cycle;
    int snoops;
    bit redispatched;
    bit completed;

    function new();
      after_fence_flush = 1'b0;
      has_address = 1'b0;
      misaligned = 1'b0;
      tlb_fault = 1'b0;
      tlb_miss = 1'b0;
      walk_pending = 1'b0;
      walk_failed = 1'b0;
      unit_completed = 1'b0;
      unit_complete_cycle = -1;
      unit_exception = 1'b0;
      read_cycle = -1;
      go_cycle = -1;
      left_cycle = -1;
      acked_cycle = -1;
      barriers = 0;
      barrier_cycle = -1;
      barrier_stalls = 0;
      aliases_done = '0;
      invals = 0;
      inval_dones = 0;
      first_inval_cycle = -1;
      mshr_waited = 1'b0;
      amo_request_cycle = -1;
      amo_response = 1'b0;
      amo_error = 1'b0;
      sc_decided = 1'b0;
      sc_success = 1'b0;
      sc_decide_cycle = -1;
      write_cycle = -1;
      snoops = 0;
      redispatched = 1'b0;
      completed = 1'b0;
    endfunction

    function bit is_fence();
      return op == MEM_FENCE || op == MEM_FENCE_TSO;
    endfunction

    // FENCE_O counts as W and FENCE_I as R
    function bit write_then_read();
      return op == MEM_FENCE && (pred[FENCE_W] || pred[FENCE_O]) &&
          (succ[FENCE_R] || succ[FENCE_I]);
    endfunction

    function bit needs_barrier();
      return is_fence() || op == MEM_AMO || rl;
    endfunction

    function bit holds_order();
      return is_fence() || op == MEM_AMO || aq;
    endfunction

    function line_t line();
      return pa[PA_W-1:LINE_OFFSET_W];
    endfunction

    function int bytes();
      return (size == SIZE_D) ? 8 : 4;
    endfunction
  endclass

  class amo_model;
    string name;
    int now;
    int lq_entries;
    int stb2_entries;
    bit four_banks;
    bit pairs;
    int alias_count;
    bit fenced;
    amo_record records[$];
    int flushes;

    // Record ids from the stated numbering, held from dispatch until a completion after go or a
    // flush, and the id of the next record
    amo_id_t held[$];
    amo_id_t next_id;
    bit fences_flushed;

    // Reservation of one line
    bit reservation;
    line_t reservation_line;
    va_t reservation_va;

    // A probe of the reserved line took the reservation away
    bit reservation_probed;
    bit reservation_doubt;
    int reservation_since;
    line_t reservation_probed_line;
    bit reservation_was_probed;

    // The last µop that completed with an exception, which must have no other effect
    amo_record last_exception;

    // Probe acknowledgements by cycle and line
    int probe_cycles[$];
    line_t probe_lines[$];

    // SC WRITEs accepted and not yet acknowledged, and the SC that owes its LQ search
    int sc_writes_open;
    amo_record snoop_due;

    // Identifiers of SC and AMO records that have completed, which the core never issues again
    lq_id_t done_lq[$];
    sq_id_t done_sq[$];

    // Checks whose mismatches are reported but do not stop the run
    string known_issues[$];
    int known_hits[string];
    int errors;

    int n_complete[8];
    int n_issue_matches;
    int n_exceptions;
    int n_sc_success;
    int n_sc_fail;
    int n_sc_probed;
    int n_misaligned;
    int n_redispatch;
    int n_walk_faults[2];
    int n_amo_mshr_waits;
    int n_tied_fences;
    int n_full_tail[2];
    int n_fence_bounds;
    int n_hold_checks;
    int n_claims;
    int n_after_fence_flush;
    int n_fenced_amo;
    int n_full_stb2[8];

    function new(string model_name, csl_cfg_t cfg);
      name = model_name;
      lq_entries = int'(cfg.lq_entries);
      stb2_entries = int'(cfg.stb2_entries);
      pairs = cfg.variant == VARIANT_B;
      four_banks = cfg.banks == 4 && !pairs;
      fenced = 1'b0;
      alias_count = four_banks ? 4 : 2;
      errors = 0;
      for (int index = 0; index < 8; index++) n_complete[index] = 0;
      n_exceptions = 0;
      n_sc_success = 0;
      n_sc_fail = 0;
      n_sc_probed = 0;
      n_misaligned = 0;
      n_redispatch = 0;
      n_walk_faults = '{0, 0};
      n_amo_mshr_waits = 0;
      n_tied_fences = 0;
      n_full_tail[0] = 0;
      n_full_tail[1] = 0;
      n_fence_bounds = 0;
      n_hold_checks = 0;
      n_claims = 0;
      n_issue_matches = 0;
      n_after_fence_flush = 0;
      n_fenced_amo = 0;
      for (int index = 0; index < 8; index++) n_full_stb2[index] = 0;
      reset();
    endfunction

    function void reset();
      records.delete();
      held.delete();
      next_id = '0;
      fences_flushed = 1'b0;
      flushes = 0;
      probe_cycles.delete();
      probe_lines.delete();
      reservation = 1'b0;
      reservation_probed = 1'b0;
      reservation_doubt = 1'b0;
      sc_writes_open = 0;
      snoop_due = null;
      last_exception = null;
      done_lq.delete();
      done_sq.delete();
    endfunction

    function void mismatch(string check, string message);
      foreach (known_issues[index]) begin
        if (known_issues[index] == check) begin
          if (!known_hits.exists(check)) known_hits[check] = 0;
          known_hits[check]++;
          if (known_hits[check] <= 3) begin
            $display("%s: cycle %0d: KNOWN ISSUE %s: %s", name, now, check, message);
          end
          return;
        end
      end
      errors++;
      $display("%s: cycle %0d: MISMATCH %s: %s", name, now, check, message);
      if (errors >= 5) $fatal(1, "%s: %s: %s", name, check, message);
    endfunction

    // Identifier order from the wrap-bit definition
    function bit lq_before(lq_id_t a, lq_id_t b);
      if (a[LQ_ID_W-1] == b[LQ_ID_W-1]) return a[LQ_IDX_W-1:0] < b[LQ_IDX_W-1:0];
      return a[LQ_IDX_W-1:0] > b[LQ_IDX_W-1:0];
    endfunction

    function bit sq_before(sq_id_t a, sq_id_t b);
      if (a[SQ_ID_W-1] == b[SQ_ID_W-1]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
      return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
    endfunction

    // Stores still in STB2 in front of a boundary, counted from the oldest one. A boundary with
    // the oldest store's index and the other wrap bit has a full STB2 in front of it.
    function int stores_ahead(sq_id_t oldest, sq_id_t boundary);
      int distance;
      distance = int'(boundary[SQ_IDX_W-1:0]) - int'(oldest[SQ_IDX_W-1:0]);
      if (boundary[SQ_ID_W-1] != oldest[SQ_ID_W-1]) distance += stb2_entries;
      return distance;
    endfunction

    function lq_id_t lq_next(lq_id_t id);
      if (int'(id[LQ_IDX_W-1:0]) == lq_entries - 1) return {~id[LQ_ID_W-1], {LQ_IDX_W{1'b0}}};
      return id + lq_id_t'(1);
    endfunction

    function logic [XLEN-1:0] extend(logic [XLEN-1:0] raw, mem_size_e size);
      return (size == SIZE_W) ? {{32{raw[31]}}, raw[31:0]} : raw;
    endfunction

    function int find_rob(rob_id_t rob);
      foreach (records[index]) begin
        if (records[index].rob == rob && !records[index].completed) return index;
      end
      return -1;
    endfunction

    function int head();
      foreach (records[index]) if (!records[index].completed) return index;
      return -1;
    endfunction

    function bit is_atomic(mem_op_e op);
      return op inside {MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO};
    endfunction

    // Position of the flush point among the held records, which are in program order. A point
    // that names no held record must be the next id, and removes none.
    function int flush_position(csl_flush_t flush);
      foreach (held[index]) if (held[index] == flush.amo_id) return index;
      return held.size();
    endfunction

    // A record is removed by the flush of this cycle
    function bit removed_by(amo_record record, csl_flush_t flush);
      int position;
      position = flush_position(flush);
      for (int index = position; index < held.size(); index++) begin
        if (held[index] == record.id) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit gone_now(amo_ports_t p, amo_record record);
      return p.flush_valid && removed_by(record, p.flush);
    endfunction

    function bit probed_in(line_t line, int first, int last);
      foreach (probe_cycles[index]) begin
        if (probe_lines[index] == line && probe_cycles[index] >= first &&
            probe_cycles[index] <= last) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function int last_probe(line_t line);
      for (int index = probe_cycles.size() - 1; index >= 0; index--) begin
        if (probe_lines[index] == line) return probe_cycles[index];
      end
      return -1;
    endfunction

    // A fill into the set of the reserved line under the map in force, in its bank or in either
    // bank of its pair
    function bit fill_in_reserved_set(amo_ports_t p);
      int home;
      logic [SET_W-1:0] set;
      if (four_banks && !fenced) begin
        home = int'(reservation_va[7:6]);
        set  = reservation_va[13:8];
      end else begin
        home = pairs ? 2 * int'(reservation_va[6]) : int'(reservation_va[6]);
        set  = reservation_va[12:7];
      end
      for (int bank = 0; bank < SLICES; bank++) begin
        if (p.fill_seen[bank] && p.fill_set[bank] == set &&
            (bank == home || (pairs && !fenced && bank == home + 1))) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Per-cycle entry: compare outputs, then advance
    function void step(amo_ports_t p, int cycle);
      now = cycle;
      if (!p.rst_n) begin
        reset();
        return;
      end
      fenced = p.bank_map == MAP_FENCED;
      alias_count = (four_banks && !fenced) ? 4 : 2;
      check_dispatch_ready(p);
      note_inputs(p);
      check_claims(p);
      check_issue(p);
      check_barrier(p);
      check_amo(p);
      check_sc(p);
      check_redispatch(p);
      check_completion(p);
      check_order_hold(p);
      check_write_ack(p);
      check_pending(p);
      apply_flush_and_dispatch(p);
      if (probe_cycles.size() > 256) begin
        void'(probe_cycles.pop_front());
        void'(probe_lines.pop_front());
      end
    endfunction

    // A group is refused only for want of records, and taken whenever four are free. Records
    // are counted as held at the start of the cycle.
    function void check_dispatch_ready(amo_ports_t p);
      int needed;
      needed = 0;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (p.dispatch.slot[slot].valid && is_atomic(p.dispatch.slot[slot].op)) needed++;
      end
      if (p.dispatch_valid && p.dispatch_ready && held.size() + needed > 8) begin
        mismatch("dispatch", $sformatf(
                 "group of %0d atomics accepted with %0d records held", needed, held.size()));
      end
      if (p.dispatch_valid && !p.dispatch_ready && held.size() <= 4) begin
        mismatch("dispatch", $sformatf("group refused with %0d records held", held.size()));
      end
    endfunction

    // Inputs that the rules refer to
    function void note_inputs(amo_ports_t p);
      int writes_open;
      writes_open = sc_writes_open;
      if (p.write_ack && writes_open > 0) writes_open--;
      // Probe acknowledgements and fills clear the reservation, an SC deciding
      // in the same cycle included
      if (p.probe_ack) begin
        probe_cycles.push_back(now);
        probe_lines.push_back(p.probe_ack_line);
      end
      if (reservation && p.probe_ack && p.probe_ack_line == reservation_line &&
          !p.sc_done_valid) begin
        reservation = 1'b0;
        reservation_probed = 1'b1;
        reservation_probed_line = reservation_line;
      end
      if (reservation && fill_in_reserved_set(p) && !p.sc_done_valid) begin
        reservation = 1'b0;
      end

      foreach (records[index]) begin
        amo_record record;
        record = records[index];
        if (record.completed) continue;

        // Older stores left STB2 and were acknowledged
        if (record.left_cycle < 0 && stores_ahead(p.visible_sq_id, record.sq) <= 0)
          record.left_cycle = now;
        if (record.left_cycle >= 0 && record.acked_cycle < 0 && p.drain_acked &&
            writes_open == 0) begin
          record.acked_cycle = now;
        end

        // Address, data and translation from E3
        for (int slot = 0; slot < SLICES; slot++) begin
          csl_e3_t e3;
          e3 = p.e3[slot];
          if (!e3.valid || (e3.uop.split && e3.uop.part)) continue;
          if ((record.op == MEM_LR && e3.uop.kind == UOP_LOAD && e3.uop.lq_id == record.lq) ||
              ((record.op == MEM_SC || record.op == MEM_AMO) && e3.uop.kind == UOP_STORE &&
               e3.uop.lq_id == record.lq && e3.uop.sq_id == record.sq)) begin
            record.has_address = 1'b1;
            record.va = e3.uop.va;
            record.pa = e3.tlb.pa;
            record.data = e3.uop.data;
            record.misaligned = e3.uop.split || ((record.size == SIZE_D) ? (e3.uop.va[2:0] != 0) :
                                                 (e3.uop.va[1:0] != 0));
            record.tlb_fault = e3.tlb.fault;
            record.tlb_cause = e3.tlb.cause;
            record.tlb_miss = e3.tlb.miss;
            record.walk_pending = e3.tlb.miss && (record.op == MEM_AMO);
            record.walk_id = e3.tlb.walk_id;
          end
        end

        // A walk that ends with a fault, in the cycle of the miss or later, makes an AMO fault
        if (record.walk_pending && p.walk_done_valid && p.walk_done_id == record.walk_id) begin
          record.walk_pending = 1'b0;
          if (p.walk_done_fault || p.walk_done_access) begin
            record.walk_failed = 1'b1;
            record.walk_cause  = p.walk_done_access ? CauseStoreAccess : CauseStorePage;
          end
        end

        // The value of an LR is its first return that is not cancelled
        for (int slot = 0; slot < SLICES; slot++) begin
          if (record.op == MEM_LR && record.read_cycle < 0 && p.e4[slot].valid &&
              p.e4[slot].uop.kind == UOP_LOAD && p.e4[slot].uop.lq_id == record.lq &&
              p.load_ok[slot]) begin
            record.read_cycle = now;
            record.read_value = p.e4[slot].data;
          end
        end

        // Go names the oldest record. Count fences dispatched after a flush that removed two or
        // more fences, and µops that have a full STB2 in front.
        if (p.go && p.go_rob_id == record.rob && record.go_cycle < 0) begin
          record.go_cycle = now;
          if (record.after_fence_flush) n_after_fence_flush++;
          if (stores_ahead(p.visible_sq_id, record.sq) == stb2_entries) n_full_stb2[record.op]++;
        end
      end
    endfunction

    // Completions of the LQ and STB2 for an LR or SC, and AMO results in E3
    function void check_claims(amo_ports_t p);
      for (int slot = 0; slot < SLICES; slot++) begin
        int index;
        bit want;
        index = -1;
        if (p.load_complete[slot].valid) index = find_rob(p.load_complete[slot].rob_id);
        want = index >= 0 && records[index].op == MEM_LR;
        if (p.load_complete[slot].valid && !(want && gone_now(
                p, records[index]
            )) && p.load_complete_taken[slot] != want) begin
          mismatch("claim", $sformatf(
                   "load completion of rob %0h taken %0d, expected %0d",
                   p.load_complete[slot].rob_id,
                   p.load_complete_taken[slot],
                   want
                   ));
        end
        if (!p.load_complete[slot].valid && p.load_complete_taken[slot]) begin
          mismatch("claim", $sformatf("load completion slot %0d taken while empty", slot));
        end
        if (want && p.load_complete_taken[slot])
          note_unit_completion(records[index], p.load_complete[slot]);

        index = -1;
        if (p.store_complete[slot].valid) index = find_rob(p.store_complete[slot].rob_id);
        want = index >= 0 && records[index].op == MEM_SC;
        if (p.store_complete[slot].valid && !(want && gone_now(
                p, records[index]
            )) && p.store_complete_taken[slot] != want) begin
          mismatch("claim", $sformatf(
                   "store completion of rob %0h taken %0d, expected %0d",
                   p.store_complete[slot].rob_id,
                   p.store_complete_taken[slot],
                   want
                   ));
        end
        if (!p.store_complete[slot].valid && p.store_complete_taken[slot]) begin
          mismatch("claim", $sformatf("store completion slot %0d taken while empty", slot));
        end
        if (want && p.store_complete_taken[slot])
          note_unit_completion(records[index], p.store_complete[slot]);

        // An AMO is matched by both identifiers and a store kind
        want = 1'b0;
        if (p.e3[slot].valid && p.e3[slot].uop.kind == UOP_STORE) begin
          foreach (records[other]) begin
            if (records[other].op == MEM_AMO && !records[other].completed &&
                records[other].lq == p.e3[slot].uop.lq_id &&
                records[other].sq == p.e3[slot].uop.sq_id) begin
              want = 1'b1;
            end
          end
        end
        if (p.e3_amo[slot] != want) begin
          mismatch("claim", $sformatf(
                   "E3 slot %0d AMO claim %0d, expected %0d", slot, p.e3_amo[slot], want));
        end
        n_claims++;
      end
    endfunction

    // Stores issued with the identifiers of an SC or AMO in flight
    function void check_issue(amo_ports_t p);
      for (int slot = 0; slot < SLICES; slot++) begin
        bit want;
        bit judged;
        want   = 1'b0;
        judged = 1'b1;
        foreach (records[index]) begin
          amo_record record;
          record = records[index];
          if (!(record.op inside {MEM_SC, MEM_AMO}) || record.lq != p.issue_lq_id[slot] ||
              record.sq != p.issue_sq_id[slot]) begin
            continue;
          end
          if (gone_now(
                  p, record
              ) || (p.complete_valid && p.complete_ready && p.complete.rob_id == record.rob)) begin
            judged = 1'b0;
          end else begin
            want = p.issue_store[slot];
          end
        end
        foreach (done_lq[index]) begin
          if (!want && done_lq[index] == p.issue_lq_id[slot] &&
              done_sq[index] == p.issue_sq_id[slot]) begin
            judged = 1'b0;
          end
        end
        if (judged && p.issue_atomic[slot] != want) begin
          mismatch("issue_match", $sformatf(
                   "issue port %0d store %0d lq %0h sq %0h: match %0d, expected %0d",
                   slot,
                   p.issue_store[slot],
                   p.issue_lq_id[slot],
                   p.issue_sq_id[slot],
                   p.issue_atomic[slot],
                   want
                   ));
        end
        if (judged && want) n_issue_matches++;
      end
    endfunction

    function void note_unit_completion(amo_record record, csl_complete_slot_t completion);
      if (record.unit_completed) return;
      record.unit_completed = 1'b1;
      record.unit_complete_cycle = now;
      record.unit_exception = completion.exception;
      record.unit_cause = completion.cause;
      record.unit_tval = completion.tval;
    endfunction

    // One barrier per µop that needs it, once every older store has left STB2
    function void check_barrier(amo_ports_t p);
      int index;
      index = head();
      if (p.barrier_valid && !p.barrier_ready && index >= 0) records[index].barrier_stalls++;
      if (!(p.barrier_valid && p.barrier_ready)) return;
      if ((index < 0 || records[index].go_cycle < 0) && last_exception != null &&
          last_exception.go_cycle >= 0 && last_exception.needs_barrier()) begin
        mismatch("exception_effect", $sformatf(
                 "barrier after %s rob %0h completed with an exception",
                 last_exception.op.name(),
                 last_exception.rob
                 ));
        return;
      end
      if (index < 0 || records[index].go_cycle < 0) begin
        mismatch("barrier", "barrier without a started µop at the head");
        return;
      end
      if (!records[index].needs_barrier()) begin
        mismatch("barrier", $sformatf("barrier from %s without rl", records[index].op.name()));
      end
      if (records[index].barriers > 0) mismatch("barrier", "second barrier of one µop");
      if (stores_ahead(p.visible_sq_id, records[index].sq) > 0) begin
        mismatch("barrier", "barrier before every older store left STB2");
      end
      records[index].barriers++;
      records[index].barrier_cycle = now;
    endfunction

    // AMO: no open MSHR, READs blocked, every alias invalidated, then the request
    function void check_amo(amo_ports_t p);
      int index;
      amo_record record;
      index = head();
      if (index < 0 || records[index].op != MEM_AMO) begin
        if (p.inval_valid && p.inval_ready)
          mismatch("amo", "invalidation without an AMO at the head");
        if (p.l2_req_valid && p.l2_req.op == L2_AMO)
          mismatch("amo", "AMO request without an AMO at the head");
        return;
      end
      record = records[index];

      if (p.inval_valid && p.inval_ready) begin
        if (record.go_cycle < 0 || record.go_cycle > now) mismatch("amo", "invalidation before go");
        if (record.acked_cycle < 0)
          mismatch("amo", "invalidation before older stores were acknowledged");
        if (p.inval.line != record.line()) mismatch("amo", "invalidation of another line");
        if (int'(p.inval.alias_bits) >= alias_count || record.aliases_done[p.inval.alias_bits]) begin
          mismatch("amo", $sformatf("invalidation of alias %0d again", p.inval.alias_bits));
        end
        if (record.invals == 0) begin
          record.first_inval_cycle = now;
          if (!(p.mshr_query_line == record.line() && !p.mshr_line_open)) begin
            mismatch("amo", "first invalidation while an MSHR may be open for the line");
          end
        end
        record.aliases_done[p.inval.alias_bits] = 1'b1;
        record.invals++;
      end
      if (p.inval_done && record.invals > record.inval_dones) record.inval_dones++;
      if (record.go_cycle >= 0 && record.acked_cycle >= 0 && record.invals == 0 &&
          !record.mshr_waited && p.mshr_query_line == record.line() && p.mshr_line_open) begin
        record.mshr_waited = 1'b1;
        n_amo_mshr_waits++;
      end

      // READs of the line stay blocked from the invalidation to the response
      if (record.invals > 0 && !record.amo_response &&
          !(p.read_block_valid && p.read_block_line == record.line())) begin
        mismatch("amo", "READ of the AMO line not blocked");
      end

      if (p.l2_req_valid && p.l2_req.op == L2_AMO) begin
        logic [XLEN-1:0] operand;
        logic [XLEN-1:0] expected;
        if (record.invals != alias_count || record.inval_dones != alias_count) begin
          mismatch("amo", "AMO request before every alias was invalidated");
        end
        if (record.acked_cycle < 0)
          mismatch("amo", "AMO request before older stores were acknowledged");
        expected = record.data >> (8 * int'(record.pa[2:0]));
        operand  = p.l2_req.amo_operand;
        if (record.size == SIZE_W) begin
          expected[XLEN-1:32] = '0;
          operand[XLEN-1:32]  = '0;
        end
        if (p.l2_req.line != record.line() || p.l2_req.amo_offset != record.pa[5:0] ||
            p.l2_req.amo_op != record.amo_op || p.l2_req.amo_size != record.size ||
            p.l2_req.aq != record.aq || p.l2_req.rl != record.rl || operand != expected) begin
          mismatch("amo", "AMO request fields");
        end
        if (p.l2_req_ready) record.amo_request_cycle = now;
      end
      if (p.amo_rsp_valid && record.amo_request_cycle >= 0 && !record.amo_response) begin
        logic [XLEN-1:0] old;
        old = '0;
        for (int byte_index = 0; byte_index < record.bytes(); byte_index++) begin
          old[8*byte_index+:8] = p.amo_rsp.data[int'(record.pa[5:0])+byte_index];
        end
        record.amo_response = 1'b1;
        record.amo_old = extend(old, record.size);
        record.amo_error = p.amo_rsp.error;
      end
    endfunction

    // SC: decide from the reservation, WRITE its bytes, hold probe acknowledgements
    function void check_sc(amo_ports_t p);
      int index;
      amo_record record;
      index = head();
      if (index >= 0) record = records[index];

      if (p.sc_done_valid) begin
        if (index < 0 || record.op != MEM_SC || record.sc_decided) begin
          mismatch("sc", "SC outcome without an SC at the head");
        end else begin
          bit possible;
          bit certain;
          if (p.sc_done_sq_id != record.sq) mismatch("sc", "SC outcome names another store");
          if (record.go_cycle < 0) mismatch("sc", "SC decided before go");
          if (record.acked_cycle < 0)
            mismatch("sc", "SC decided before older stores were acknowledged");
          reservation_was_probed = reservation_probed && reservation_probed_line == record.line();
          possible = reservation && reservation_line == record.line() &&
              !(p.probe_ack && p.probe_ack_line == record.line());
          certain = possible && !reservation_doubt && !fill_in_reserved_set(p);
          if (p.sc_done_success && !possible) mismatch("sc", "SC succeeded without a reservation");
          if (!p.sc_done_success && certain) begin
            mismatch("sc_reservation", $sformatf(
                     "SC rob %0h failed with the reservation of its line held since cycle %0d, last probed in cycle %0d",
                     record.rob,
                     reservation_since,
                     last_probe(
                         record.line()
                     )
                     ));
          end
          record.sc_decided = 1'b1;
          record.sc_success = p.sc_done_success;
          record.sc_decide_cycle = now;
          reservation = 1'b0;
          reservation_probed = 1'b0;
          if (p.sc_done_success) n_sc_success++;
          else n_sc_fail++;
          if (!p.sc_done_success && reservation_was_probed) n_sc_probed++;
        end
      end

      // The WRITE of a successful SC
      if (p.l2_req_valid && p.l2_req.op == L2_WRITE) begin
        if (index < 0 || record.op != MEM_SC || !record.sc_decided || !record.sc_success) begin
          mismatch("sc", "WRITE without a successful SC at the head");
        end else begin
          for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
            int lane;
            bit want;
            lane = byte_index - 8 * int'(record.pa[5:3]);
            want = lane >= 0 && lane < 8 && lane >= int'(record.pa[2:0]) &&
                lane < int'(record.pa[2:0]) + record.bytes();
            if (p.l2_req.mask[byte_index] != want ||
                (want && p.l2_req.data[byte_index] != record.data[lane])) begin
              mismatch("sc", $sformatf("SC WRITE byte %0d", byte_index));
              break;
            end
          end
          if (p.l2_req.line != record.line()) mismatch("sc", "SC WRITE line");
          if (now > record.sc_decide_cycle && !p.l2_req_ready &&
              !(p.ack_hold && p.ack_hold_line == record.line())) begin
            mismatch("ack_hold", "probe acknowledgements not held while the SC WRITE waits");
          end
          if (p.l2_req_ready && p.ack_hold && p.ack_hold_line == record.line()) begin
            mismatch("ack_hold", "probe acknowledgements still held when the SC WRITE is accepted");
          end
          if (p.l2_req_ready) begin
            record.write_cycle = now;
            sc_writes_open++;
            snoop_due = record;
          end
        end
      end

      // A successful SC searches the LQ for its line when its WRITE is accepted or a cycle later
      if (p.snoop_valid) begin
        if (snoop_due == null || snoop_due.snoops > 0 || now > snoop_due.write_cycle + 1 ||
            p.snoop_line != snoop_due.line()) begin
          mismatch("sc", "LQ search without a successful SC WRITE");
        end else begin
          snoop_due.snoops++;
        end
      end
      if (snoop_due != null && now >= snoop_due.write_cycle + 1) begin
        if (snoop_due.snoops == 0) mismatch("sc", "successful SC did not search the LQ");
        snoop_due = null;
      end
    endfunction

    // Redispatch only of an LR probed after its read, or an AMO that missed the DTLB
    function void check_redispatch(amo_ports_t p);
      int index;
      amo_record record;
      if (!p.redispatch_valid) return;
      index = find_rob(p.redispatch.rob_id);
      if (index < 0) begin
        mismatch("redispatch", $sformatf(
                 "redispatch of rob %0h, which is not in flight", p.redispatch.rob_id));
        return;
      end
      record = records[index];
      if (gone_now(p, record)) return;
      if (index != head() || record.go_cycle < 0)
        mismatch("redispatch", "redispatch of a µop not started");
      if (p.redispatch.lq_id != record.lq || p.redispatch.sq_id != record.sq ||
          p.redispatch.skip_stb1) begin
        mismatch("redispatch", "redispatch fields");
      end
      if (record.op == MEM_LR) begin
        if (record.read_cycle < 0 || !probed_in(record.line(), record.read_cycle, now)) begin
          mismatch("redispatch", "LR redispatched without a probe of its line after the read");
        end
      end else if (record.op == MEM_AMO) begin
        if (!record.tlb_miss) mismatch("redispatch", "AMO redispatched without a DTLB miss");
        if (record.walk_failed) mismatch("redispatch", "AMO redispatched after its walk faulted");
      end else begin
        mismatch("redispatch", $sformatf("redispatch of %s", record.op.name()));
      end
      if (p.redispatch_ready) begin
        record.redispatched = 1'b1;
        n_redispatch++;
      end
    endfunction

    // Completion against the rules of each kind
    function void check_completion(amo_ports_t p);
      int index;
      amo_record record;
      logic [CAUSE_W-1:0] cause;
      bit exception;
      if (!(p.complete_valid && p.complete_ready)) return;
      index = find_rob(p.complete.rob_id);
      if (index < 0) begin
        mismatch("completion", $sformatf(
                 "completion of rob %0h, which is not in flight", p.complete.rob_id));
        return;
      end
      record = records[index];
      if (gone_now(p, record)) return;
      record.completed = 1'b1;
      if (record.op inside {MEM_SC, MEM_AMO}) begin
        done_lq.push_back(record.lq);
        done_sq.push_back(record.sq);
        if (done_lq.size() > 32) begin
          void'(done_lq.pop_front());
          void'(done_sq.pop_front());
        end
      end

      // Exceptions come first and need no go
      exception = 1'b1;
      if (record.misaligned)
        cause = (record.op == MEM_LR) ? CauseLoadMisaligned : CauseStoreMisaligned;
      else if (record.op == MEM_AMO && record.tlb_fault) cause = record.tlb_cause;
      else if (record.op == MEM_AMO && record.walk_failed) begin
        cause = record.walk_cause;
        if (cause == CauseStoreAccess) n_walk_faults[1]++;
        else n_walk_faults[0]++;
      end else if (record.unit_completed && record.unit_exception) cause = record.unit_cause;
      else if (record.op == MEM_AMO && record.amo_response && record.amo_error)
        cause = CauseStoreAccess;
      else exception = 1'b0;
      if (p.complete.exception != exception || (!exception && p.complete.cause != '0) ||
          (exception && (p.complete.cause != cause ||
                                                              p.complete.tval != record.va))) begin
        mismatch("exception", $sformatf(
                 "%s rob %0h: exception %0d cause %0d tval %0h, expected %0d cause %0d",
                 record.op.name(),
                 record.rob,
                 p.complete.exception,
                 p.complete.cause,
                 p.complete.tval,
                 exception,
                 cause
                 ));
      end
      if (exception) begin
        last_exception = record;
        n_exceptions++;
        if (record.misaligned) n_misaligned++;
        return;
      end
      if (held.size() == 0 || held[0] != record.id) begin
        mismatch("completion", $sformatf(
                 "%s rob %0h with record id %0h completed, the oldest record is %0h",
                 record.op.name(),
                 record.rob,
                 record.id,
                 (held.size() != 0) ? held[0] : next_id
                 ));
      end else begin
        void'(held.pop_front());
      end
      if (record.go_cycle < 0 || record.go_cycle >= now) begin
        mismatch("completion", $sformatf("%s completed before go", record.op.name()));
      end
      if (record.needs_barrier() && record.barriers == 0) begin
        mismatch("barrier", $sformatf("%s completed without its barrier", record.op.name()));
      end
      n_complete[record.op]++;
      case (record.op)
        MEM_FENCE, MEM_FENCE_TSO: begin
          if (p.complete.value != '0) mismatch("fence", "fence value");
          if (record.write_then_read() && record.acked_cycle < 0) begin
            mismatch("fence",
                     "FENCE with W before and R after completed before older acknowledgements");
          end
        end
        MEM_LR: begin
          if (record.read_cycle < 0) mismatch("lr", "LR completed without a read");
          else if (p.complete.value != extend(record.read_value, record.size)) begin
            mismatch("lr", $sformatf(
                     "LR value %0h, expected %0h",
                     p.complete.value,
                     extend(
                         record.read_value, record.size
                     )
                     ));
          end
          if (record.read_cycle >= 0 && probed_in(
                  record.line(), record.read_cycle + 2, now - 1
              )) begin
            mismatch("lr_probe", $sformatf(
                     "LR rob %0h read in cycle %0d completed although its line was probed in cycle %0d",
                     record.rob,
                     record.read_cycle,
                     last_probe(
                         record.line()
                     )
                     ));
          end
          if (!record.unit_completed || record.unit_complete_cycle >= now) begin
            mismatch("lr", "LR completed before its load check");
          end
          if (record.rl && record.acked_cycle < 0)
            mismatch("lr", "LR.rl completed before older acknowledgements");
          reservation = 1'b1;
          reservation_since = now;
          reservation_probed = 1'b0;
          reservation_doubt = probed_in(record.line(), now, now);
          reservation_line = record.line();
          reservation_va = record.va;
        end
        MEM_SC: begin
          if (!record.sc_decided) mismatch("sc", "SC completed without a decision");
          else if (p.complete.value != (record.sc_success ? 64'd0 : 64'd1)) begin
            mismatch("sc", $sformatf(
                     "SC value %0d after outcome %0d", p.complete.value, record.sc_success));
          end
          if (record.sc_success && (record.write_cycle < 0 || record.write_cycle > now)) begin
            mismatch("sc", "SC completed before its WRITE was accepted");
          end
        end
        MEM_AMO: begin
          if (fenced) n_fenced_amo++;
          if (!record.amo_response || record.amo_old != p.complete.value) begin
            mismatch("amo", $sformatf(
                     "AMO value %0h, expected %0h", p.complete.value, record.amo_old));
          end
        end
        default: mismatch("completion", "completion of a plain load or store");
      endcase
    endfunction

    // Loads behind an incomplete fence, AMO or acquire are marked for the squash
    function void check_order_hold(amo_ports_t p);
      foreach (records[index]) begin
        amo_record record;
        lq_id_t bound;
        record = records[index];
        if (record.completed || !record.holds_order()) continue;
        if (record.dispatch_cycle >= now) continue;
        bound = (record.op == MEM_LR || record.op == MEM_AMO) ? lq_next(record.lq) : record.lq;
        n_hold_checks++;
        if (!p.order_hold_valid || lq_before(bound, p.order_hold_lq_id)) begin
          mismatch("order_hold", $sformatf(
                   "hold %0d bound %0h with %s rob %0h incomplete, bound %0h",
                   p.order_hold_valid,
                   p.order_hold_lq_id,
                   record.op.name(),
                   record.rob,
                   bound
                   ));
        end
        break;
      end
    endfunction

    // The WRITE_ACK of an SC WRITE is claimed, no other
    function void check_write_ack(amo_ports_t p);
      if (p.write_ack_taken && !p.write_ack)
        mismatch("write_ack", "acknowledgement taken without one");
      if (p.write_ack && p.write_ack_taken != (sc_writes_open > 0)) begin
        mismatch(
            "write_ack", $sformatf(
            "acknowledgement taken %0d with %0d SC WRITEs open", p.write_ack_taken, sc_writes_open
            ));
      end
      if (p.write_ack && sc_writes_open > 0) sc_writes_open--;
    endfunction

    // Time bounds of fences
    function void check_pending(amo_ports_t p);
      int index;
      amo_record record;
      int bound;
      index = head();
      if (index < 0) return;
      record = records[index];
      if (!record.is_fence() || record.go_cycle < 0 || record.completed) return;
      if (p.complete_valid && p.complete.rob_id == record.rob) return;
      bound = record.go_cycle + 4;
      if (record.left_cycle < 0) return;
      if (record.left_cycle + 2 > bound) bound = record.left_cycle + 2;
      if (record.write_then_read()) begin
        if (record.acked_cycle < 0) return;
        if (record.acked_cycle + 2 > bound) bound = record.acked_cycle + 2;
      end
      bound += record.barrier_stalls;
      n_fence_bounds++;
      if (now > bound) begin
        mismatch("fence_time", $sformatf(
                 "%s rob %0h not offered for completion by cycle %0d",
                 record.op.name(),
                 record.rob,
                 bound
                 ));
        record.barrier_stalls += 1000;
      end
    endfunction

    // Remove what a flush removes, then record the group taken with the ids of the stated
    // numbering
    function void apply_flush_and_dispatch(amo_ports_t p);
      amo_record kept[$];
      amo_id_t expected;
      if (p.flush_valid) begin
        int position;
        int fences;
        flushes++;
        position = flush_position(p.flush);
        if (position == held.size() && p.flush.amo_id != next_id) begin
          mismatch("flush_range", $sformatf(
                   "flush to record id %0h, which is neither held nor the next id %0h",
                   p.flush.amo_id,
                   next_id
                   ));
        end
        fences = 0;
        foreach (records[index]) begin
          amo_record record;
          record = records[index];
          if (record.completed || !removed_by(record, p.flush)) continue;
          record.completed = 1'b1;
          if (!record.is_fence()) continue;
          fences++;
          if (record.lq == p.flush.lq_id && record.sq == p.flush.sq_id) n_tied_fences++;
          if (record.lq == {~p.flush.lq_id[LQ_ID_W-1], p.flush.lq_id[LQ_IDX_W-1:0]})
            n_full_tail[0]++;
          if (record.sq == {~p.flush.sq_id[SQ_ID_W-1], p.flush.sq_id[SQ_IDX_W-1:0]})
            n_full_tail[1]++;
        end
        while (held.size() > position) void'(held.pop_back());
        next_id = p.flush.amo_id;
        if (fences >= 2) fences_flushed = 1'b1;
      end
      foreach (records[index]) if (!records[index].completed) kept.push_back(records[index]);
      records = kept;


      if (!(p.dispatch_valid && p.dispatch_ready)) return;
      expected = next_id;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        csl_dispatch_slot_t uop;
        amo_record record;
        uop = p.dispatch.slot[slot];
        if (!uop.valid) continue;
        if (p.dispatch_amo_id[slot] != expected) begin
          mismatch("dispatch_id", $sformatf(
                   "slot %0d %s: record id %0h, expected %0h",
                   slot,
                   uop.op.name(),
                   p.dispatch_amo_id[slot],
                   expected
                   ));
        end
        if (!is_atomic(uop.op)) continue;
        record = new();
        record.op = uop.op;
        record.size = uop.size;
        record.aq = uop.aq;
        record.rl = uop.rl;
        record.amo_op = uop.amo_op;
        record.pred = uop.fence_pred;
        record.succ = uop.fence_succ;
        record.rob = uop.rob_id;
        record.lq = p.dispatch_lq_id[slot];
        record.sq = p.dispatch_sq_id[slot];
        record.id = expected;
        record.dispatch_cycle = now;
        if (record.is_fence() && fences_flushed) begin
          record.after_fence_flush = 1'b1;
          fences_flushed = 1'b0;
        end
        records.push_back(record);
        held.push_back(expected);
        expected = expected + amo_id_t'(1);
      end
      next_id = expected;
    endfunction

    function void report();
      $display(
          "%s: model: completions fence %0d fence.tso %0d lr %0d sc %0d amo %0d, exceptions %0d",
          name, n_complete[MEM_FENCE], n_complete[MEM_FENCE_TSO], n_complete[MEM_LR],
          n_complete[MEM_SC], n_complete[MEM_AMO], n_exceptions);
      $display(
          "%s: model: SC success %0d fail %0d (%0d after a probe), misaligned %0d, redispatches %0d",
          name, n_sc_success, n_sc_fail, n_sc_probed, n_misaligned, n_redispatch);
      $display("%s: model: AMO walks that faulted: page fault %0d, access fault %0d", name,
               n_walk_faults[0], n_walk_faults[1]);
      $display(
          "%s: model: fences flushed with boundaries equal to the flush %0d, at the tail of a full LQ %0d and STB2 %0d",
          name, n_tied_fences, n_full_tail[0], n_full_tail[1]);
      $display(
          "%s: model: AMOs held by an open MSHR %0d, fence bounds %0d, squash bound checks %0d, claims %0d",
          name, n_amo_mshr_waits, n_fence_bounds, n_hold_checks, n_claims);
      $display("%s: model: issue matches %0d, fences after a flush of two or more fences %0d",
               name, n_issue_matches, n_after_fence_flush);
      $display(
          "%s: model: go with a full STB2 in front: fence %0d, AMO %0d, AMOs under the fenced map %0d",
          name, n_full_stb2[MEM_FENCE], n_full_stb2[MEM_AMO], n_fenced_amo);
      foreach (known_hits[check]) begin
        $display("%s: KNOWN ISSUE %s: %0d mismatches", name, check, known_hits[check]);
      end
    endfunction
  endclass

endpackage
