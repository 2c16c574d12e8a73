// STB2 reference model

package tb_stb2_model_pkg;
  import csl_pkg::*;

  // Stores below the head kept for the written-store window, three cycles of leaving
  localparam int LeftKept = 3 * int'(COMMIT_STORES) + 2;

  // Everything the model sees of the unit in one cycle
  typedef struct {
    logic rst_n;
    logic dispatch_offer;
    logic dispatch_valid;
    csl_dispatch_t dispatch;
    logic dispatch_ready;
    sq_id_t [DISPATCH_WIDTH-1:0] dispatch_sq_id;
    csl_e3_t [SLICES-1:0] e3;
    logic ssbd;
    logic [SLICES-1:0] release_valid;
    logic [SLICES-1:0] release_data;
    logic [SLICES-1:0] check_rsp_valid;
    csl_check_rsp_t [SLICES-1:0] check_rsp;
    csl_complete_slot_t [SLICES-1:0] complete;
    logic [SLICES-1:0] replay_valid;
    csl_uop_t [SLICES-1:0] replay_uop;
    logic [SLICES-1:0] replay_ready;
    logic walk_done_valid;
    walk_id_t walk_done_id;
    logic walk_done_fault;
    logic walk_done_access;
    logic [COMMIT_STORES-1:0] commit_stores;
    logic [COMMIT_STORES-1:0] drain_valid;
    csl_store_commit_t [COMMIT_STORES-1:0] drain;
    logic drain_ready;
    logic [SLICES-1:0] wb_valid;
    csl_store_commit_t [SLICES-1:0] wb;
    logic [SLICES-1:0] wb_ready;
    int wb_credit[SLICES];
    sq_id_t visible_sq_id;
    logic empty;
    logic flush_valid;
    csl_flush_t flush;
    logic sc_done_valid;
    sq_id_t sc_done_sq_id;
    logic sc_done_success;
    logic replay_hold;
    csl_bank_map_e bank_map;
  } stb2_ports_t;

  typedef enum int {
    PART_NOT_RUN,
    PART_WALK,
    PART_READY,
    PART_REPLAY,
    PART_KNOWN,
    PART_FAULT
  } part_state_e;

  // Outcome of one load check
  typedef struct {
    bit release_data;
    bit pass;
    bit wait_store;
    sq_id_t wait_sq_id;
  } verdict_t;

  // One load between C1 and C4
  typedef struct {
    int slot;
    int e3_cycle;
    lq_id_t lq_id;
    bit release_checked;
    verdict_t verdict[2];
    int variants;
    bit variant_ok[2];
    bit killed;
    int kill_cycle;
  } load_check_t;

  class stb2_part;
    part_state_e state;
    csl_uop_t uop;
    pa_t pa;
    int walk;
    int ready_cycle;
    int known_cycle;
    int left_cycle;
    int bank_grants;
    logic [CAUSE_W-1:0] cause;

    function new();
      state = PART_NOT_RUN;
      uop = '0;
      pa = '0;
      walk = -1;
      ready_cycle = -1;
      known_cycle = -1;
      left_cycle = -1;
      bank_grants = 0;
      cause = '0;
    endfunction
  endclass

  class stb2_store;
    int seq;
    rob_id_t rob_id;
    int parts;
    stb2_part part[2];
    bit committed;
    int commit_cycle;
    bit resolved;
    int resolve_cycle;
    bit resolve_exact;
    bit completed;
    bit sc;
    bit sc_decided;
    bit sc_success;

    function new(int seq_value, rob_id_t rob);
      seq = seq_value;
      rob_id = rob;
      parts = 0;
      part[0] = new();
      part[1] = new();
      committed = 1'b0;
      commit_cycle = -1;
      resolved = 1'b0;
      resolve_cycle = -1;
      resolve_exact = 1'b0;
      completed = 1'b0;
      sc = 1'b0;
      sc_decided = 1'b0;
      sc_success = 1'b0;
    endfunction

    function bit all_left();
      if (parts == 0) return 1'b0;
      for (int index = 0; index < parts; index++) begin
        if (part[index].left_cycle < 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit has_fault();
      for (int index = 0; index < parts; index++) begin
        if (part[index].state == PART_FAULT) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int fault_part();
      for (int index = 0; index < parts; index++) begin
        if (part[index].state == PART_FAULT) return index;
      end
      return 0;
    endfunction
  endclass

  class stb2_model;
    string name;
    int depth;
    int address_banks;
    int full_map_banks;
    csl_bank_map_e last_map;
    bit map_seen;
    int lq_entries;

    // Checks whose mismatches are reported but do not stop the run
    string known_issues[$];
    int known_hits[string];
    int errors;

    int now;
    int reset_cycle;
    int head_seq;

    // Head at the start of the previous cycle. A part that leaves STB2 waits
    // one cycle in the write-out stage before its write buffer takes it, so
    // the visible id and the dispatch room follow this head.
    int last_head_seq;

    // Parts in the write-out stage, written into their banks in this cycle,
    // and a successful SC whose leaving shows only then
    logic [SLICES-1:0] staged_banks;
    csl_store_commit_t staged_record[SLICES];
    int staged_sc;
    bit staged_sc_allowed;
    bit staged_sc_required;
    int staged_sc_bank;
    int commit_seq;
    int tail_seq;
    stb2_store stores[int];
    load_check_t checks[$];

    // A replay port may rest for one cycle after its offer is taken or flushed
    int offer_ended[SLICES];

    // Last cycle with replay_hold_i high, and the offers of the cycle before
    int hold_cycle;
    logic [SLICES-1:0] last_offer_valid;
    logic [SLICES-1:0] last_offer_taken;
    csl_uop_t [SLICES-1:0] last_offer;

    // A failed SC leaves without a transfer, so leaving in its commit cycle shows only a cycle later
    int sc_maybe_left;

    // Completion bound for a store whose last part ended with its walk
    int walk_complete_bound;

    // Counts of what the model has seen, read by the testbench
    int n_dispatch_groups;
    int n_refused_groups;
    int n_stores;
    int n_checks;
    int n_pass;
    int n_fail;
    int n_wait;
    int n_stb1_pass;
    int n_skip_wait;
    int n_ssbd_wait;
    int n_ssbd_unknown_wait;
    int n_window_wait;
    int n_variant_loads;
    int n_released;
    int n_released_ssbd;
    int n_checked_ssbd;
    int n_completions;
    int n_fault_completions;
    int n_walk_completions;
    int n_replays;
    int n_left;
    int n_dual_left;
    int n_flushes;
    int n_killed_checks;
    int n_wraps;
    int n_sc_decided;
    int n_sc_left_success;
    int n_sc_left_fail;
    int n_sc_alone;
    int n_hold_cycles;
    int n_map_switches;
    int n_order_checks;

    function new(string model_name, csl_cfg_t cfg, int banks);
      name = model_name;
      depth = int'(cfg.stb2_entries);
      address_banks = banks;
      full_map_banks = banks;
      lq_entries = int'(cfg.lq_entries);
      walk_complete_bound = 64;
      errors = 0;
      n_dispatch_groups = 0;
      n_refused_groups = 0;
      n_stores = 0;
      n_checks = 0;
      n_pass = 0;
      n_fail = 0;
      n_wait = 0;
      n_stb1_pass = 0;
      n_skip_wait = 0;
      n_ssbd_wait = 0;
      n_ssbd_unknown_wait = 0;
      n_window_wait = 0;
      n_variant_loads = 0;
      n_released = 0;
      n_released_ssbd = 0;
      n_checked_ssbd = 0;
      n_completions = 0;
      n_fault_completions = 0;
      n_walk_completions = 0;
      n_replays = 0;
      n_left = 0;
      n_dual_left = 0;
      n_flushes = 0;
      n_killed_checks = 0;
      n_wraps = 0;
      n_sc_decided = 0;
      n_sc_left_success = 0;
      n_sc_left_fail = 0;
      n_sc_alone = 0;
      n_hold_cycles = 0;
      n_map_switches = 0;
      n_order_checks = 0;
      last_map = MAP_FULL;
      map_seen = 1'b0;
      now = 0;
      reset();
    endfunction

    // Report a mismatch, and stop unless the check is a listed known issue
    function void mismatch(string check, string message);
      foreach (known_issues[index]) begin
        if (known_issues[index] == check) begin
          if (!known_hits.exists(check)) known_hits[check] = 0;
          known_hits[check]++;
          if (known_hits[check] <= 30) begin
            $display("%s: cycle %0d: KNOWN ISSUE %s: %s", name, now, check, message);
          end
          return;
        end
      end
      errors++;
      $display("%s: cycle %0d: MISMATCH %s: %s", name, now, check, message);
      $fatal(1, "%s: %s: %s", name, check, message);
    endfunction

    function void reset();
      stores.delete();
      checks.delete();
      head_seq = 0;
      last_head_seq = 0;
      staged_banks = '0;
      staged_sc = -1;
      commit_seq = 0;
      tail_seq = 0;
      reset_cycle = now;
      sc_maybe_left = -1;
      for (int bank = 0; bank < SLICES; bank++) offer_ended[bank] = -1;
      hold_cycle = -10;
      last_offer_valid = '0;
      last_offer_taken = '0;
      last_offer = '0;
    endfunction

    // Identifier arithmetic from the wrap-bit definition

    function sq_id_t id_of(int seq);
      sq_id_t id;
      id[SQ_IDX_W-1:0] = SQ_IDX_W'(seq % depth);
      id[SQ_ID_W-1] = ((seq / depth) % 2) != 0;
      return id;
    endfunction

    // Two LQ ids in flight are at most the depth apart. At exactly the depth
    // (a full LQ flushed to its tail) the first is the older one.
    function bit lq_before(lq_id_t a, lq_id_t b);
      int position_a;
      int position_b;
      int distance;
      position_a = int'(a[LQ_ID_W-1]) * lq_entries + int'(a[LQ_IDX_W-1:0]);
      position_b = int'(b[LQ_ID_W-1]) * lq_entries + int'(b[LQ_IDX_W-1:0]);
      distance   = (position_b - position_a + 2 * lq_entries) % (2 * lq_entries);
      return distance >= 1 && distance <= lq_entries;
    endfunction

    // Sequence number of an id between the head and the tail, or -1
    function int seq_in_queue(sq_id_t id);
      for (int seq = head_seq; seq <= tail_seq; seq++) begin
        if (id_of(seq) == id) return seq;
      end
      return -1;
    endfunction

    function int bank_of_va(va_t va);
      return (address_banks == 4) ? int'(va[7:6]) : int'(va[6]);
    endfunction

    function logic [ALIAS_W-1:0] alias_of_va(va_t va);
      return (address_banks == 4) ? va[13:12] : {1'b0, va[12]};
    endfunction

    function int held();
      return tail_seq - head_seq;
    endfunction

    // Entries freed by the previous cycle's write-out count one cycle later
    function int free_entries();
      return depth - (tail_seq - last_head_seq);
    endfunction

    function bit is_stb2_op(mem_op_e op);
      return op == MEM_STORE || op == MEM_SC;
    endfunction

    function int group_need(csl_dispatch_t group);
      int need;
      need = 0;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (group.slot[slot].valid && is_stb2_op(group.slot[slot].op)) need++;
      end
      return need;
    endfunction

    // Outputs that name a uop removed by a flush of the same cycle are not judged
    function bit load_removed_now(stb2_ports_t p, lq_id_t lq_id);
      return p.flush_valid && !lq_before(lq_id, p.flush.lq_id);
    endfunction

    function bit store_removed_now(stb2_ports_t p, int seq);
      int flush_seq;
      if (!p.flush_valid) return 1'b0;
      flush_seq = -1;
      for (int candidate = commit_seq; candidate <= tail_seq; candidate++) begin
        if (id_of(candidate) == p.flush.sq_id) flush_seq = candidate;
      end
      return flush_seq >= 0 && seq >= flush_seq;
    endfunction

    // Address view of the load check

    // A part counts as a store the cache cannot show to a load in E3 in
    // cycle now when its address was written before now (or in now when the
    // same-cycle variant is asked) and its write buffer had not taken it
    // before the load's E2. The write buffer takes a part in the cycle after
    // it leaves STB2.
    function bit part_unseen(stb2_part part, bit same_cycle);
      if (part.state != PART_KNOWN) return 1'b0;
      if (part.known_cycle > now || (part.known_cycle == now && !same_cycle)) return 1'b0;
      if (part.left_cycle >= 0 && part.left_cycle < now - 2) return 1'b0;
      return 1'b1;
    endfunction

    // A store still in STB2 without its whole address at the load's E2
    function bit store_unknown(stb2_store store, bit same_cycle);
      if (store.all_left()) return 1'b0;
      if (store.parts == 0) return 1'b1;
      for (int index = 0; index < store.parts; index++) begin
        stb2_part part;
        part = store.part[index];
        if (part.left_cycle >= 0) continue;
        if (part.state != PART_KNOWN) return 1'b1;
        if (part.known_cycle > now || (part.known_cycle == now && !same_cycle)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Youngest older store covering any byte of the mask, or -1
    function int youngest_cover(logic [PA_W-1:3] granule, logic [GRANULE_BYTES-1:0] mask,
                                int boundary, bit same_cycle);
      for (int seq = boundary - 1; seq >= head_seq - LeftKept; seq--) begin
        if (!stores.exists(seq)) continue;
        for (int index = 0; index < stores[seq].parts; index++) begin
          stb2_part part;
          part = stores[seq].part[index];
          if (part_unseen(
                  part, same_cycle
              ) && part.pa[PA_W-1:3] == granule && (part.uop.mask & mask) != '0) begin
            return seq;
          end
        end
      end
      return -1;
    endfunction

    function int youngest_unknown(int boundary, bit same_cycle);
      for (int seq = boundary - 1; seq >= head_seq; seq--) begin
        if (stores.exists(seq) && store_unknown(stores[seq], same_cycle)) return seq;
      end
      return -1;
    endfunction

    // Expected release and check result of a load in E3 in cycle now
    function verdict_t judge(csl_e3_t e3, bit ssbd, int boundary, bit same_cycle);
      verdict_t verdict;
      logic [PA_W-1:3] granule;
      logic [GRANULE_BYTES-1:0] mask;
      bit bytes_pass;
      bit any_stb1;
      int covering;
      int unknown;
      int hold;

      granule = e3.tlb.pa[PA_W-1:3];
      mask = e3.uop.mask;

      // Apply the byte rule
      bytes_pass = 1'b1;
      any_stb1 = 1'b0;
      for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
        int youngest;
        if (!mask[byte_index]) continue;
        youngest = youngest_cover(granule, 8'(1 << byte_index), boundary, same_cycle);
        if (e3.fwd.stb1[byte_index]) begin
          any_stb1 = 1'b1;
          if (youngest < 0 || e3.fwd.sq_id[byte_index] != id_of(youngest)) bytes_pass = 1'b0;
        end else if (youngest >= 0) begin
          bytes_pass = 1'b0;
        end
      end

      covering = youngest_cover(granule, mask, boundary, same_cycle);
      unknown  = youngest_unknown(boundary, same_cycle);

      // Decide the data release in C1
      if (ssbd) verdict.release_data = covering < 0 && unknown < 0 && !any_stb1;
      else verdict.release_data = covering < 0 || any_stb1;

      // Decide pass, wait or fail in C4
      hold = covering;
      if (ssbd && unknown > hold) hold = unknown;
      verdict.wait_sq_id = (hold >= 0) ? id_of(hold) : '0;
      if (e3.uop.skip_stb1) begin
        verdict.wait_store = hold >= 0;
        verdict.pass = hold < 0;
      end else if (!bytes_pass) begin
        verdict.wait_store = 1'b0;
        verdict.pass = 1'b0;
      end else if (ssbd) begin
        verdict.wait_store = hold >= 0;
        verdict.pass = hold < 0;
      end else begin
        verdict.wait_store = 1'b0;
        verdict.pass = 1'b1;
      end
      return verdict;
    endfunction

    // Stimulus helper: the store STB1 should have supplied a byte from
    function int stb1_source(logic [PA_W-1:3] granule, int byte_index, int boundary);
      return youngest_cover(granule, 8'(1 << byte_index), boundary, 1'b0);
    endfunction

    function bit same_verdict(verdict_t a, verdict_t b);
      return a.release_data == b.release_data && a.pass == b.pass && a.wait_store == b.wait_store &&
          (!a.wait_store || a.wait_sq_id == b.wait_sq_id);
    endfunction

    function string verdict_text(verdict_t verdict);
      string text;
      text = $sformatf("release %0d ", verdict.release_data);
      if (verdict.pass) return {text, "pass"};
      if (!verdict.wait_store) return {text, "fail"};
      return {text, $sformatf("wait on %0h", verdict.wait_sq_id)};
    endfunction

    // Per-cycle entry: compare outputs, then move the model to the next cycle
    function void step(stb2_ports_t p, int cycle);
      int head_at_start;
      now = cycle;
      if (!p.rst_n) begin
        check_in_reset(p);
        reset();
        return;
      end
      follow_map(p);
      settle_staged_sc(p);
      head_at_start = head_seq;
      check_dispatch(p);
      settle_failed_sc(p);
      check_visible(p);
      check_releases(p);
      check_results(p);
      check_completions(p);
      check_replays(p);
      check_write_out(p);
      start_checks(p);
      update(p);
      last_head_seq = head_at_start;
    endfunction

    function void check_in_reset(stb2_ports_t p);
      if (p.dispatch_ready || |p.replay_valid || |p.check_rsp_valid || |p.release_valid ||
          |p.drain_valid || |p.wb_valid) begin
        mismatch("reset_outputs", "a valid or ready output is high in reset");
      end
      for (int slot = 0; slot < SLICES; slot++) begin
        if (p.complete[slot].valid) mismatch("reset_outputs", "completion in reset");
      end
    endfunction

    // Dispatch readiness and identifiers
    function void check_dispatch(stb2_ports_t p);
      int need;
      int next;
      need = group_need(p.dispatch);
      if (now >= reset_cycle + 4 && free_entries() >= 4 && !p.dispatch_ready) begin
        mismatch("dispatch_ready", $sformatf("not ready with %0d free entries", free_entries()));
      end
      if (p.dispatch_offer && p.dispatch_ready && need > free_entries()) begin
        mismatch("dispatch_ready", $sformatf(
                 "group of %0d stores accepted with %0d free", need, free_entries()));
      end
      if (!(p.dispatch_valid && p.dispatch_ready)) return;
      next = tail_seq;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (!p.dispatch.slot[slot].valid) continue;
        if (p.dispatch_sq_id[slot] != id_of(next)) begin
          mismatch("dispatch_id", $sformatf(
                   "slot %0d got %0h, expected %0h", slot, p.dispatch_sq_id[slot], id_of(next)));
        end
        if (is_stb2_op(p.dispatch.slot[slot].op)) next++;
      end
    endfunction

    function bit is_sc(int seq);
      return stores.exists(seq) && stores[seq].sc;
    endfunction

    // Take a failed SC as gone if the visible id moved past it after its commit cycle
    function void settle_failed_sc(stb2_ports_t p);
      if (sc_maybe_left < 0) return;
      if (sc_maybe_left == head_seq && is_sc(head_seq) && p.visible_sq_id != id_of(head_seq)) begin
        stores[head_seq].part[0].left_cycle = now - 1;
        n_left++;
        n_sc_left_fail++;
        while (stores.exists(
            head_seq
        ) && stores[head_seq].all_left() && head_seq < commit_seq) begin
          head_seq++;
        end
      end
      sc_maybe_left = -1;
    endfunction

    function void check_visible(stb2_ports_t p);
      int held_or_staged;
      held_or_staged = tail_seq - last_head_seq;
      if (p.visible_sq_id != id_of(last_head_seq)) begin
        mismatch("visible_sq_id", $sformatf(
                 "%0h, expected %0h", p.visible_sq_id, id_of(last_head_seq)));
      end
      if (p.empty != (held_or_staged == 0)) begin
        mismatch("empty", $sformatf(
                 "empty %0d with %0d stores held or staged", p.empty, held_or_staged));
      end
    endfunction

    // Settle a successful SC that could leave in the previous cycle, seen now
    // on its write buffer
    function void settle_staged_sc(stb2_ports_t p);
      bit leaves;
      if (staged_sc < 0) return;
      leaves = p.wb_valid[staged_sc_bank] && p.wb_ready[staged_sc_bank] &&
          same_record(p.wb[staged_sc_bank], record_of(stores[staged_sc], 0));
      if (leaves && !staged_sc_allowed) begin
        mismatch("sc_write_out", $sformatf("SC %0d leaves out of turn", staged_sc));
      end
      if (staged_sc_required && !leaves) begin
        mismatch("write_out_rate", $sformatf("SC %0d can leave but does not", staged_sc));
      end
      if (leaves) begin
        stores[staged_sc].part[0].left_cycle = now - 1;
        staged_banks[staged_sc_bank] = 1'b1;
        staged_record[staged_sc_bank] = record_of(stores[staged_sc], 0);
        n_left++;
        n_sc_left_success++;
        while (stores.exists(
            head_seq
        ) && stores[head_seq].all_left() && head_seq < commit_seq) begin
          head_seq++;
        end
      end
      staged_sc = -1;
    endfunction

    // Data release in the cycle after C1
    function void check_releases(stb2_ports_t p);
      bit due[SLICES];
      for (int slot = 0; slot < SLICES; slot++) due[slot] = 1'b0;
      foreach (checks[index]) begin
        load_check_t check;
        bit any;
        check = checks[index];
        if (check.e3_cycle != now - 1) continue;
        due[check.slot] = 1'b1;
        if (check.killed || load_removed_now(p, check.lq_id)) continue;
        if (!p.release_valid[check.slot]) begin
          mismatch("release", $sformatf("slot %0d: no release for lq %0h", check.slot, check.lq_id
                   ));
          continue;
        end
        if (!check.release_checked) continue;
        any = 1'b0;
        for (int variant = 0; variant < check.variants; variant++) begin
          if (p.release_data[check.slot] == check.verdict[variant].release_data) any = 1'b1;
          else checks[index].variant_ok[variant] = 1'b0;
        end
        if (!any) begin
          mismatch("release", $sformatf(
                   "slot %0d lq %0h: release %0d, expected %0d",
                   check.slot,
                   check.lq_id,
                   p.release_data[check.slot],
                   check.verdict[0].release_data
                   ));
        end
      end
      for (int slot = 0; slot < SLICES; slot++) begin
        if (!due[slot] && p.release_valid[slot]) begin
          mismatch("release", $sformatf("slot %0d: release without a checked load", slot));
        end
      end
    endfunction

    // Check results three cycles after C1
    function void check_results(stb2_ports_t p);
      bit due[SLICES];
      load_check_t kept[$];
      for (int slot = 0; slot < SLICES; slot++) due[slot] = 1'b0;
      foreach (checks[index]) begin
        load_check_t check;
        check = checks[index];
        if (check.e3_cycle + 3 != now) begin
          kept.push_back(check);
          continue;
        end
        due[check.slot] = 1'b1;
        if (check.killed && check.kill_cycle < now) begin
          if (p.check_rsp_valid[check.slot]) begin
            mismatch("check_flush", $sformatf(
                     "slot %0d: result for lq %0h removed by a flush", check.slot, check.lq_id));
          end
          continue;
        end
        if (check.killed || load_removed_now(p, check.lq_id)) continue;
        if (!p.check_rsp_valid[check.slot]) begin
          mismatch("check_result", $sformatf(
                   "slot %0d: no result for lq %0h", check.slot, check.lq_id));
          continue;
        end
        compare_result(check, p.check_rsp[check.slot]);
      end
      checks = kept;
      for (int slot = 0; slot < SLICES; slot++) begin
        if (!due[slot] && p.check_rsp_valid[slot]) begin
          mismatch("check_result", $sformatf("slot %0d: result without a load in C4", slot));
        end
      end
    endfunction

    function void compare_result(load_check_t check, csl_check_rsp_t rsp);
      bit any;
      verdict_t seen;
      any = 1'b0;
      seen.release_data = 1'b0;
      seen.pass = rsp.pass;
      seen.wait_store = rsp.wait_store;
      seen.wait_sq_id = rsp.wait_sq_id;
      for (int variant = 0; variant < check.variants; variant++) begin
        verdict_t expected;
        expected = check.verdict[variant];
        if (!check.variant_ok[variant]) continue;
        if (rsp.pass == expected.pass && rsp.wait_store == expected.wait_store &&
            (!expected.wait_store || rsp.wait_sq_id == expected.wait_sq_id)) begin
          any = 1'b1;
        end
      end
      if (rsp.lq_id != check.lq_id) begin
        mismatch("check_result", $sformatf(
                 "slot %0d: result names lq %0h, expected %0h", check.slot, rsp.lq_id, check.lq_id
                 ));
      end
      if (!any) begin
        mismatch("check_result", $sformatf(
                 "slot %0d lq %0h from cycle %0d: %s, expected %s%s",
                 check.slot,
                 check.lq_id,
                 check.e3_cycle,
                 verdict_text(
                     seen
                 ),
                 verdict_text(
                     check.verdict[0]
                 ),
                 (check.variants > 1) ? {" or ", verdict_text(
                     check.verdict[1]
                 )} : ""
                 ));
      end
      if (rsp.pass) n_pass++;
      else if (rsp.wait_store) n_wait++;
      else n_fail++;
    endfunction

    // Store completions
    function void check_completions(stb2_ports_t p);
      for (int slot = 0; slot < SLICES; slot++) begin
        int seq;
        stb2_store store;
        int part;
        if (!p.complete[slot].valid) continue;
        seq = -1;
        foreach (stores[key]) begin
          if (stores[key].rob_id == p.complete[slot].rob_id && !stores[key].completed) seq = key;
        end
        if (seq < 0) begin
          mismatch(
              "completion", $sformatf(
              "slot %0d completes rob %0h, which no store awaits", slot, p.complete[slot].rob_id));
          continue;
        end
        store = stores[seq];
        if (!store.resolved) begin
          mismatch("completion", $sformatf("store %0d completes before its parts are known", seq));
        end else if (store.resolve_exact && now != store.resolve_cycle + 3) begin
          mismatch(
              "completion", $sformatf(
              "store %0d completes in cycle %0d, expected %0d", seq, now, store.resolve_cycle + 3));
        end else if (!store.resolve_exact && now <= store.resolve_cycle) begin
          mismatch("completion", $sformatf("store %0d completes before its walk ended", seq));
        end
        part = store.fault_part();
        if (p.complete[slot].exception != store.has_fault()) begin
          mismatch("completion", $sformatf(
                   "store %0d exception %0d, expected %0d",
                   seq,
                   p.complete[slot].exception,
                   store.has_fault()
                   ));
        end else if (store.has_fault() && (p.complete[slot].cause != store.part[part].cause ||
                                           p.complete[slot].tval != store.part[part].uop.va)) begin
          mismatch("completion", $sformatf(
                   "store %0d cause %0d tval %0h, expected %0d %0h",
                   seq,
                   p.complete[slot].cause,
                   p.complete[slot].tval,
                   store.part[part].cause,
                   store.part[part].uop.va
                   ));
        end
        if (p.complete[slot].value != '0) begin
          mismatch("completion_value", $sformatf(
                   "store %0d completes with value %0h", seq, p.complete[slot].value));
        end
        store.completed = 1'b1;
        n_completions++;
        if (store.has_fault()) n_fault_completions++;
        if (!store.resolve_exact) n_walk_completions++;
      end
      foreach (stores[seq]) begin
        stb2_store store;
        store = stores[seq];
        if (!store.resolved || store.completed || store_removed_now(p, seq)) continue;
        if (now >= store.resolve_cycle + (store.resolve_exact ? 3 : walk_complete_bound)) begin
          mismatch("completion", $sformatf("store %0d has not completed by cycle %0d", seq, now));
          store.completed = 1'b1;
        end
      end
    endfunction

    // Map addresses to banks under the map in force in this cycle
    function void follow_map(stb2_ports_t p);
      address_banks = (p.bank_map == MAP_FULL) ? full_map_banks : 2;
      if (map_seen && p.bank_map != last_map) n_map_switches++;
      last_map = p.bank_map;
      map_seen = 1'b1;
    endfunction

    // Replays of stores whose walk ended
    function void check_replays(stb2_ports_t p);
      for (int bank = 0; bank < SLICES; bank++) begin
        string due;
        due = "";
        foreach (stores[seq]) begin
          for (int index = 0; index < stores[seq].parts; index++) begin
            stb2_part part;
            part = stores[seq].part[index];
            if (part.state == PART_READY && bank_of_va(part.uop.va) == bank) begin
              if (part.ready_cycle <= now - 3 && due == "") begin
                due = $sformatf(
                    "store %0d part %0d, whose walk ended in cycle %0d",
                    seq,
                    index,
                    part.ready_cycle
                );
              end
              if (part.bank_grants > 2 * depth) begin
                mismatch(
                    "replay", $sformatf(
                    "store %0d part %0d passed over by %0d replays", seq, index, part.bank_grants));
                part.bank_grants = 0;
              end
            end
          end
        end
        if (p.replay_valid[bank] && hold_cycle == now - 1 &&
            (!last_offer_valid[bank] || last_offer_taken[bank] ||
             last_offer[bank] != p.replay_uop[bank])) begin
          mismatch("replay_hold", $sformatf(
                   "bank %0d loads a new replay offer of %0h under the hold",
                   bank,
                   p.replay_uop[bank].sq_id
                   ));
        end
        if (due != "" && !p.replay_valid[bank] && offer_ended[bank] != now - 1 &&
            hold_cycle < now - 2) begin
          mismatch("replay_offer", $sformatf("bank %0d offers no replay for %s", bank, due));
        end
        if (p.replay_valid[bank]) begin
          int seq;
          int index;
          csl_uop_t uop;
          uop = p.replay_uop[bank];
          seq = seq_in_queue(uop.sq_id);
          if (seq < 0 || !stores.exists(seq)) begin
            mismatch("replay", $sformatf(
                     "bank %0d replays id %0h, which is not held", bank, uop.sq_id));
            continue;
          end
          index = (stores[seq].parts == 2) ? int'(uop.part) : 0;
          if (stores[seq].part[index].state != PART_READY) begin
            mismatch("replay", $sformatf(
                     "bank %0d replays store %0d part %0d, which is not due", bank, seq, index));
            continue;
          end
          if (!same_store_uop(uop, stores[seq].part[index].uop) || bank_of_va(uop.va) != bank) begin
            mismatch("replay", $sformatf(
                     "bank %0d replay of store %0d carries wrong fields", bank, seq));
          end
          if (!(last_offer_valid[bank] && !last_offer_taken[bank] && last_offer[bank] == uop)) begin
            check_replay_order(bank, seq, index);
          end
        end
      end
    endfunction

    // A new offer names the oldest part of its bank among the parts whose walk
    // ended three cycles ago or earlier
    function void check_replay_order(int bank, int seq, int index);
      n_order_checks++;
      foreach (stores[other]) begin
        for (int part = 0; part < stores[other].parts; part++) begin
          if (stores[other].part[part].state == PART_READY && bank_of_va(
                  stores[other].part[part].uop.va
              ) == bank && stores[other].part[part].ready_cycle <= now - 3 &&
                  (other < seq || (other == seq && part < index))) begin
            mismatch("replay_order", $sformatf(
                     "bank %0d offers store %0d part %0d ahead of store %0d part %0d",
                     bank,
                     seq,
                     index,
                     other,
                     part
                     ));
          end
        end
      end
    endfunction

    function bit same_store_uop(csl_uop_t a, csl_uop_t b);
      return a.kind == UOP_STORE && a.size == b.size && a.lq_id == b.lq_id && a.sq_id == b.sq_id &&
          a.va == b.va && a.mask == b.mask && a.data == b.data && a.split == b.split &&
          a.part == b.part && a.nfs == b.nfs;
    endfunction

    function csl_store_commit_t record_of(stb2_store store, int index);
      csl_store_commit_t record;
      record = '0;
      record.sq_id = id_of(store.seq);
      record.pa = store.part[index].pa;
      record.alias_bits = alias_of_va(store.part[index].uop.va);
      record.mask = store.part[index].uop.mask;
      record.data = store.part[index].uop.data;
      return record;
    endfunction

    function bit same_record(csl_store_commit_t seen, csl_store_commit_t expected);
      return seen.sq_id == expected.sq_id && seen.pa == expected.pa &&
          seen.alias_bits == expected.alias_bits && seen.mask == expected.mask &&
          seen.data == expected.data;
    endfunction

    // Two oldest parts that have not left, in program order
    function void write_out_candidates(output int seqs[COMMIT_STORES],
                                       output int parts[COMMIT_STORES], output int found);
      found = 0;
      for (int seq = head_seq; seq < tail_seq && found < COMMIT_STORES; seq++) begin
        if (!stores.exists(seq) || stores[seq].parts == 0) break;
        for (int index = 0; index < stores[seq].parts && found < COMMIT_STORES; index++) begin
          if (stores[seq].part[index].left_cycle < 0) begin
            seqs[found]  = seq;
            parts[found] = index;
            found++;
          end
        end
      end
    endfunction

    // Committed parts leave in program order when the drain takes them and
    // every target bank has credit beyond what the stage writes into it now.
    // The write buffers take them from the stage in the next cycle.
    function void check_write_out(stb2_ports_t p);
      int seqs[COMMIT_STORES];
      int parts[COMMIT_STORES];
      int found;
      bit fire[COMMIT_STORES];
      logic [SLICES-1:0] banks_fired;
      logic [SLICES-1:0] credit_ok;
      csl_store_commit_t fired_record[SLICES];
      int commits_now;

      // The stage writes what left in the previous cycle, and nothing else
      if ((p.wb_valid & p.wb_ready) != staged_banks) begin
        mismatch("write_out", $sformatf(
                 "write buffers take %b, the stage holds parts for %b",
                 p.wb_valid & p.wb_ready,
                 staged_banks
                 ));
      end
      for (int bank = 0; bank < SLICES; bank++) begin
        credit_ok[bank] = p.wb_credit[bank] > int'(staged_banks[bank]);
        if (staged_banks[bank] && p.wb_valid[bank] && !same_record(
                p.wb[bank], staged_record[bank]
            )) begin
          mismatch("write_out", $sformatf(
                   "write buffer %0d carries a wrong record for store %0h",
                   bank,
                   staged_record[bank].sq_id
                   ));
        end
        if (p.wb_valid[bank] && !p.wb_ready[bank]) begin
          mismatch("write_out", $sformatf("write buffer %0d refuses a staged part", bank));
        end
      end

      write_out_candidates(seqs, parts, found);
      commits_now = int'(p.commit_stores);
      banks_fired = '0;
      for (int slot = 0; slot < COMMIT_STORES; slot++) begin
        bit allowed;
        bit required;
        stb2_store store;
        int bank;
        fire[slot] = p.drain_valid[slot] && p.drain_ready;
        if (slot >= found) begin
          if (p.drain_valid[slot])
            mismatch("write_out", $sformatf("drain slot %0d offers nothing", slot));
          continue;
        end
        store = stores[seqs[slot]];
        bank  = bank_of_va(store.part[parts[slot]].uop.va);

        // Write out a committed SC alone, to its write buffer only when it succeeded
        if (store.sc) begin
          fire[slot] = 1'b0;
          if (p.drain_valid[slot]) begin
            mismatch("sc_write_out", $sformatf("drain slot %0d offers SC %0d", slot, seqs[slot]));
          end
          allowed = slot == 0 && (store.committed || seqs[slot] - commit_seq < commits_now) &&
              (!store.sc_success || credit_ok[bank]);
          required = allowed && store.committed;
          if (store.sc_success) begin
            if (slot == 0) begin
              staged_sc = seqs[slot];
              staged_sc_allowed = allowed;
              staged_sc_required = required;
              staged_sc_bank = bank;
            end
          end else if (required) begin
            stores[seqs[slot]].part[0].left_cycle = now;
            n_left++;
            n_sc_left_fail++;
          end else if (allowed) begin
            sc_maybe_left = seqs[slot];
          end
          if (required && found > 1 &&
              (stores[seqs[1]].committed || seqs[1] - commit_seq < commits_now)) begin
            n_sc_alone++;
          end
          continue;
        end

        // A store committed in this cycle may leave now or later
        allowed = (store.committed || seqs[slot] - commit_seq < commits_now) && p.drain_ready &&
            credit_ok[bank] && (slot == 0 || (fire[0] && !banks_fired[bank]));
        required = allowed && store.committed;
        if (p.drain_valid[slot] && !same_record(p.drain[slot], record_of(store, parts[slot]))) begin
          mismatch("write_out", $sformatf(
                   "drain slot %0d carries a wrong record for store %0d", slot, seqs[slot]));
        end
        if (fire[slot] && !allowed) begin
          mismatch(
              "write_out", $sformatf(
              "store %0d part %0d leaves on slot %0d out of turn", seqs[slot], parts[slot], slot));
        end
        if (required && !fire[slot]) begin
          mismatch(
              "write_out_rate", $sformatf(
              "store %0d part %0d can leave on slot %0d but does not", seqs[slot], parts[slot], slot
              ));
        end
        if (fire[slot]) begin
          banks_fired[bank]  = 1'b1;
          fired_record[bank] = record_of(store, parts[slot]);
        end
      end

      // Note the parts that left, and stage them for their write buffers
      staged_banks = banks_fired;
      for (int bank = 0; bank < SLICES; bank++) begin
        if (banks_fired[bank]) staged_record[bank] = fired_record[bank];
      end
      for (int slot = 0; slot < COMMIT_STORES; slot++) begin
        if (slot < found && fire[slot]) begin
          stores[seqs[slot]].part[parts[slot]].left_cycle = now;
          n_left++;
          if (slot == 1) n_dual_left++;
        end
      end
    endfunction

    // Loads entering C1 in this cycle
    function void start_checks(stb2_ports_t p);
      for (int slot = 0; slot < SLICES; slot++) begin
        csl_e3_t e3;
        load_check_t check;
        int boundary;
        bit same_cycle_store;
        e3 = p.e3[slot];
        if (!e3.valid || e3.uop.kind != UOP_LOAD || !e3.tlb.hit || e3.tlb.fault) continue;
        boundary = seq_in_queue(e3.uop.sq_id);
        if (boundary < 0) begin
          $fatal(1, "%s: testbench placed a load with boundary %0h outside the queue", name,
                 e3.uop.sq_id);
        end

        // A store in E3 in this cycle may or may not be seen
        same_cycle_store = 1'b0;
        for (int other = 0; other < SLICES; other++) begin
          csl_e3_t store_e3;
          int seq;
          store_e3 = p.e3[other];
          if (!store_e3.valid || store_e3.uop.kind != UOP_STORE || !store_e3.tlb.hit ||
              store_e3.tlb.fault) begin
            continue;
          end
          seq = seq_in_queue(store_e3.uop.sq_id);
          if (seq >= 0 && seq < boundary) same_cycle_store = 1'b1;
        end

        check.slot = slot;
        check.e3_cycle = now;
        check.lq_id = e3.uop.lq_id;
        check.release_checked = e3.hit && !e3.uop.split;
        check.verdict[0] = judge(e3, p.ssbd, boundary, 1'b0);
        check.variants = 1;
        check.variant_ok[0] = 1'b1;
        check.variant_ok[1] = 1'b0;
        if (same_cycle_store) begin
          verdict_t other;
          other = judge_with_same_cycle(p, e3, boundary);
          if (!same_verdict(other, check.verdict[0])) begin
            check.verdict[1] = other;
            check.variants = 2;
            check.variant_ok[1] = 1'b1;
            n_variant_loads++;
          end
        end
        check.killed = 1'b0;
        check.kill_cycle = -1;
        checks.push_back(check);
        count_load(e3, p.ssbd, check.verdict[0], boundary);
      end
    endfunction

    // Judge a load as if the stores in E3 with it had written first
    function verdict_t judge_with_same_cycle(stb2_ports_t p, csl_e3_t e3, int boundary);
      verdict_t verdict;
      stb2_part saved_part[$];
      part_state_e saved_state[$];
      int saved_known[$];
      pa_t saved_pa[$];
      csl_uop_t saved_uop[$];
      int saved_parts[$];
      stb2_store saved_store[$];
      for (int other = 0; other < SLICES; other++) begin
        csl_e3_t store_e3;
        int seq;
        int index;
        stb2_part part;
        store_e3 = p.e3[other];
        if (!store_e3.valid || store_e3.uop.kind != UOP_STORE || !store_e3.tlb.hit ||
            store_e3.tlb.fault) begin
          continue;
        end
        seq = seq_in_queue(store_e3.uop.sq_id);
        if (seq < 0 || !stores.exists(seq)) continue;
        index = store_e3.uop.split ? int'(store_e3.uop.part) : 0;
        part  = stores[seq].part[index];
        saved_part.push_back(part);
        saved_state.push_back(part.state);
        saved_known.push_back(part.known_cycle);
        saved_pa.push_back(part.pa);
        saved_uop.push_back(part.uop);
        saved_store.push_back(stores[seq]);
        saved_parts.push_back(stores[seq].parts);
        part.state = PART_KNOWN;
        part.known_cycle = now;
        part.pa = store_e3.tlb.pa;
        part.uop = store_e3.uop;
        stores[seq].parts = store_e3.uop.split ? 2 : 1;
      end
      verdict = judge(e3, p.ssbd, boundary, 1'b1);
      foreach (saved_part[index]) begin
        saved_part[index].state = saved_state[index];
        saved_part[index].known_cycle = saved_known[index];
        saved_part[index].pa = saved_pa[index];
        saved_part[index].uop = saved_uop[index];
        saved_store[index].parts = saved_parts[index];
      end
      return verdict;
    endfunction

    function void count_load(csl_e3_t e3, bit ssbd, verdict_t verdict, int boundary);
      n_checks++;
      if (ssbd) n_checked_ssbd++;
      if (verdict.release_data && e3.hit && !e3.uop.split) begin
        if (ssbd) n_released_ssbd++;
        else n_released++;
      end
      if (verdict.pass && e3.fwd.stb1 != '0) n_stb1_pass++;
      if (verdict.wait_store && e3.uop.skip_stb1) n_skip_wait++;
      if (verdict.wait_store && ssbd && !e3.uop.skip_stb1) n_ssbd_wait++;
      if (verdict.wait_store && ssbd && youngest_cover(
              e3.tlb.pa[PA_W-1:3], e3.uop.mask, boundary, 1'b0
          ) < 0) begin
        n_ssbd_unknown_wait++;
      end
      if (verdict.wait_store) begin
        int seq;
        seq = seq_in_queue(verdict.wait_sq_id);
        if (seq < 0 || seq < head_seq) n_window_wait++;
        else if (stores.exists(seq) && stores[seq].part[0].left_cycle >= 0) n_window_wait++;
      end
    endfunction

    // Move the model past this cycle
    function void update(stb2_ports_t p);
      if (p.replay_hold) begin
        hold_cycle = now;
        n_hold_cycles++;
      end
      last_offer_valid = p.replay_valid;
      last_offer_taken = p.replay_valid & p.replay_ready;
      last_offer = p.replay_uop;

      // Take the granted replays
      for (int bank = 0; bank < SLICES; bank++) begin
        if (p.replay_valid[bank] && (p.replay_ready[bank] || p.flush_valid)) begin
          offer_ended[bank] = now;
        end
        if (p.replay_valid[bank] && p.replay_ready[bank]) begin
          int seq;
          int index;
          seq = seq_in_queue(p.replay_uop[bank].sq_id);
          if (seq < 0 || !stores.exists(seq)) continue;
          index = (stores[seq].parts == 2) ? int'(p.replay_uop[bank].part) : 0;
          stores[seq].part[index].state = PART_REPLAY;
          n_replays++;
          foreach (stores[other]) begin
            for (int part = 0; part < stores[other].parts; part++) begin
              if (stores[other].part[part].state == PART_READY && bank_of_va(
                      stores[other].part[part].uop.va
                  ) == bank) begin
                stores[other].part[part].bank_grants++;
              end
            end
          end
        end
      end

      // Write stores from E3
      for (int slot = 0; slot < SLICES; slot++) begin
        csl_e3_t e3;
        int seq;
        int index;
        stb2_part part;
        e3 = p.e3[slot];
        if (!e3.valid || e3.uop.kind != UOP_STORE) continue;
        seq = seq_in_queue(e3.uop.sq_id);
        if (seq < 0 || seq >= tail_seq || !stores.exists(seq)) begin
          $fatal(1, "%s: testbench placed a store %0h that is not held (seq %0d head %0d tail %0d)",
                 name, e3.uop.sq_id, seq, head_seq, tail_seq);
        end
        stores[seq].parts = e3.uop.split ? 2 : 1;
        index = e3.uop.split ? int'(e3.uop.part) : 0;
        part = stores[seq].part[index];
        part.uop = e3.uop;
        if (e3.tlb.fault) begin
          part.state = PART_FAULT;
          part.cause = e3.tlb.cause;
          resolve_if_done(stores[seq], 1'b1);
        end else if (e3.tlb.miss) begin
          part.walk = int'(e3.tlb.walk_id);
          if (p.walk_done_valid && p.walk_done_id == e3.tlb.walk_id) begin
            end_walk(stores[seq], part, p);
          end else begin
            part.state = PART_WALK;
          end
        end else begin
          part.state = PART_KNOWN;
          part.pa = e3.tlb.pa;
          part.known_cycle = now;
          resolve_if_done(stores[seq], 1'b1);
        end
      end

      // End the walk of waiting parts
      if (p.walk_done_valid) begin
        foreach (stores[seq]) begin
          for (int index = 0; index < stores[seq].parts; index++) begin
            stb2_part part;
            part = stores[seq].part[index];
            if (part.state == PART_WALK && part.walk == int'(p.walk_done_id)) begin
              end_walk(stores[seq], part, p);
            end
          end
        end
      end

      // Record the outcome of an SC
      if (p.sc_done_valid) begin
        int seq;
        seq = seq_in_queue(p.sc_done_sq_id);
        if (seq < commit_seq || !is_sc(seq) || stores[seq].sc_decided) begin
          $fatal(1, "%s: testbench decided %0h, which is no undecided SC", name, p.sc_done_sq_id);
        end
        stores[seq].sc_decided = 1'b1;
        stores[seq].sc_success = p.sc_done_success;
        n_sc_decided++;
      end

      // Commit
      for (int count = 0; count < int'(p.commit_stores); count++) begin
        if (!stores.exists(
                commit_seq
            ) || !stores[commit_seq].completed || stores[commit_seq].has_fault()) begin
          $fatal(1, "%s: testbench committed store %0d before it completed", name, commit_seq);
        end
        if (stores[commit_seq].sc && !stores[commit_seq].sc_decided) begin
          $fatal(1, "%s: testbench committed SC %0d before its outcome", name, commit_seq);
        end
        stores[commit_seq].committed = 1'b1;
        stores[commit_seq].commit_cycle = now;
        commit_seq++;
      end

      // Free the entries whose parts have all left
      while (stores.exists(
          head_seq
      ) && stores[head_seq].all_left() && head_seq < commit_seq) begin
        head_seq++;
      end

      // Flush back to the given identifiers
      if (p.flush_valid) flush(p.flush);

      // Allocate for the accepted group
      if (p.dispatch_valid && p.dispatch_ready) begin
        n_dispatch_groups++;
        for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
          if (p.dispatch.slot[slot].valid && is_stb2_op(p.dispatch.slot[slot].op)) begin
            stores[tail_seq] = new(tail_seq, p.dispatch.slot[slot].rob_id);
            stores[tail_seq].sc = p.dispatch.slot[slot].op == MEM_SC;
            if (tail_seq > 0 && tail_seq % depth == 0) n_wraps++;
            tail_seq++;
            n_stores++;
          end
        end
      end else if (p.dispatch_offer) begin
        n_refused_groups++;
      end

      // Keep the parts that left recently for the window view
      foreach (stores[seq]) begin
        if (seq < head_seq - LeftKept) stores.delete(seq);
      end
    endfunction

    function void end_walk(stb2_store store, stb2_part part, stb2_ports_t p);
      if (p.walk_done_fault || p.walk_done_access) begin
        part.state = PART_FAULT;
        part.cause = p.walk_done_access ? CauseStoreAccess : CauseStorePage;
        resolve_if_done(store, 1'b0);
      end else begin
        part.state = PART_READY;
        part.ready_cycle = now;
        part.bank_grants = 0;
      end
    endfunction

    // A store is complete once every part is translated or has faulted
    function void resolve_if_done(stb2_store store, bit in_e3);
      for (int index = 0; index < store.parts; index++) begin
        if (store.part[index].state != PART_KNOWN && store.part[index].state != PART_FAULT) begin
          return;
        end
      end
      if (store.resolved && store.resolve_cycle == now) begin
        store.resolve_exact = store.resolve_exact && in_e3;
        return;
      end
      if (store.resolved) return;
      store.resolved = 1'b1;
      store.resolve_cycle = now;
      store.resolve_exact = in_e3;
    endfunction

    function void flush(csl_flush_t target);
      int flush_seq;
      flush_seq = -1;
      for (int seq = commit_seq; seq <= tail_seq; seq++) begin
        if (id_of(seq) == target.sq_id) flush_seq = seq;
      end
      if (flush_seq < 0) $fatal(1, "%s: testbench flushed outside the uncommitted stores", name);
      for (int seq = flush_seq; seq < tail_seq; seq++) stores.delete(seq);
      tail_seq = flush_seq;
      n_flushes++;

      // Remove the checks of the loads that the flush removes
      foreach (checks[index]) begin
        if (!checks[index].killed && !lq_before(checks[index].lq_id, target.lq_id)) begin
          checks[index].killed = 1'b1;
          checks[index].kill_cycle = now;
          n_killed_checks++;
        end
      end
    endfunction

    function void report();
      $display("%s: model: %0d stores, %0d groups (%0d cycles refused), %0d wraps, %0d flushes",
               name, n_stores, n_dispatch_groups, n_refused_groups, n_wraps, n_flushes);
      $display("%s: model: %0d checks: %0d pass, %0d wait, %0d fail; %0d with a same-cycle store",
               name, n_checks, n_pass, n_wait, n_fail, n_variant_loads);
      $display(
          "%s: model: STB1 passes %0d, skip waits %0d, SSBD waits %0d (%0d on an unknown address), window waits %0d",
          name, n_stb1_pass, n_skip_wait, n_ssbd_wait, n_ssbd_unknown_wait, n_window_wait);
      $display("%s: model: released in cycle 4: %0d without SSBD, %0d of %0d with SSBD", name,
               n_released, n_released_ssbd, n_checked_ssbd);
      $display(
          "%s: model: %0d completions (%0d faults, %0d after a walk), %0d replays, %0d parts left (%0d on slot 1), %0d checks removed by flushes",
          name, n_completions, n_fault_completions, n_walk_completions, n_replays, n_left,
          n_dual_left, n_killed_checks);
      $display("%s: model: %0d cycles with replays held, %0d map changes, %0d new offers in order",
               name, n_hold_cycles, n_map_switches, n_order_checks);
      $display("%s: model: %0d SC outcomes, %0d left to the write buffer, %0d failed, %0d alone",
               name, n_sc_decided, n_sc_left_success, n_sc_left_fail, n_sc_alone);
      foreach (known_hits[check]) begin
        $display("%s: KNOWN ISSUE %s: %0d mismatches", name, check, known_hits[check]);
      end
    endfunction
  endclass

endpackage
