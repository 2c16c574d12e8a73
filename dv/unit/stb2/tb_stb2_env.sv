// STB2 stimulus, reference model and checks

module tb_stb2_env
  import csl_pkg::*;
  import tb_stb2_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgA,
    parameter int unsigned SeedOffset = 0,
    parameter string Name = "stb2",
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int Depth = int'(Cfg.stb2_entries);
  localparam int Banks = SLICES;
  localparam int CompleteBound = 64;
  localparam int ReplayBound = 600;

  // Device under test

  logic rst_n;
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
  sq_id_t visible_sq_id;
  logic empty;
  logic flush_valid;
  csl_flush_t flush;

  csl_stb2 #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .dispatch_valid_i  (dispatch_valid),
      .dispatch_i        (dispatch),
      .dispatch_ready_o  (dispatch_ready),
      .dispatch_sq_id_o  (dispatch_sq_id),
      .e3_i              (e3),
      .ssbd_i            (ssbd),
      .release_valid_o   (release_valid),
      .release_o         (release_data),
      .check_rsp_valid_o (check_rsp_valid),
      .check_rsp_o       (check_rsp),
      .complete_o        (complete),
      .replay_valid_o    (replay_valid),
      .replay_uop_o      (replay_uop),
      .replay_ready_i    (replay_ready),
      .walk_done_valid_i (walk_done_valid),
      .walk_done_id_i    (walk_done_id),
      .walk_done_fault_i (walk_done_fault),
      .walk_done_access_i(walk_done_access),
      .commit_stores_i   (commit_stores),
      .drain_valid_o     (drain_valid),
      .drain_o           (drain),
      .drain_ready_i     (drain_ready),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb),
      .wb_ready_i        (wb_ready),
      .visible_sq_id_o   (visible_sq_id),
      .empty_o           (empty),
      .flush_valid_i     (flush_valid),
      .flush_i           (flush),
      .bank_map_i        (MAP_FULL)
  );

  // Model state

  tb_store stores[int];
  tb_left_t left_parts[$];
  int head_seq;
  int commit_seq;
  int tail_seq;
  int now;
  int reset_cycle;
  bit walk_active[4];

  // Releases expected in the next cycle
  bit expect_release_valid[SLICES];
  bit expect_release[SLICES];

  // Check results expected three cycles after E3
  typedef struct {
    int     due;
    lq_id_t lq_id;
    bit     pass;
    bit     wait_store;
    int     wait_seq;
  } tb_check_t;
  tb_check_t expect_checks[SLICES][$];

  // Knobs of the current phase
  int p_dispatch;
  int p_store;
  int p_execute;
  int p_load;
  int p_miss;
  int p_fault;
  int p_walk_done;
  int p_walk_fault;
  int p_commit;
  int p_drain_ready;
  int p_wb_ready;
  int p_replay_ready;
  int p_flush;
  int p_near;
  int p_ssbd_toggle;

  // Activity counters
  int n_dispatched;
  int n_committed;
  int n_left;
  int n_checks;
  int n_fails;
  int n_stb1_pass;
  int n_skip_waits;
  int n_ssbd_holds;
  int n_released;
  int n_modelled;
  int n_checks_ssbd;
  int n_released_ssbd;
  int n_waits;
  int n_window_waits;
  int n_replays;
  int n_flushes;
  int n_faults;
  int n_splits;
  int n_same_cycle_walks;
  int n_wraps;
  int n_full;
  int n_pending_completes;
  int n_resets;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic sq_id_t id_of(int seq);
    sq_id_t id;
    id[SQ_IDX_W-1:0] = SQ_IDX_W'(seq % Depth);
    id[SQ_ID_W-1] = ((seq / Depth) % 2) != 0;
    return id;
  endfunction

  function automatic int bank_of_va(va_t va);
    return (Cfg.banks == 4) ? int'(va[7:6]) : int'(va[6]);
  endfunction

  function automatic logic [ALIAS_W-1:0] alias_of_va(va_t va);
    return (Cfg.banks == 4) ? va[13:12] : {1'b0, va[12]};
  endfunction

  function automatic pa_t pa_of(va_t va);
    logic [PPN_W-1:0] frame;
    frame = PPN_W'(va[47:12] * 36'h0_9E37_79B1 + 36'h0_0012_3457);
    return {frame, va[11:0]};
  endfunction

  function automatic bit lq_is_older(lq_id_t a, lq_id_t b);
    if (a[LQ_ID_W-1] == b[LQ_ID_W-1]) return a[LQ_IDX_W-1:0] < b[LQ_IDX_W-1:0];
    return a[LQ_IDX_W-1:0] > b[LQ_IDX_W-1:0];
  endfunction

  function automatic lq_id_t random_lq_id();
    lq_id_t id;
    id[LQ_IDX_W-1:0] = LQ_IDX_W'($urandom_range(int'(Cfg.lq_entries) - 1, 0));
    id[LQ_ID_W-1] = 1'($urandom_range(1, 0));
    return id;
  endfunction

  function automatic va_t random_va();
    va_t base;
    base = 64'h0000_0010_0000_0000;
    if (chance(70)) return base + va_t'($urandom_range(511, 0));
    return base + va_t'($urandom_range(16383, 0));
  endfunction

  function automatic int find_seq(sq_id_t id);
    foreach (stores[seq]) begin
      if (id_of(seq) == id) return seq;
    end
    return -1;
  endfunction

  function automatic void fail(string message);
    $display("[%0t] %s: cycle %0d: MISMATCH: %s", $time, Name, now, message);
    $fatal(1, "%s: %s", Name, message);
  endfunction

  // Give a new store its address, data and parts
  function automatic void shape_store(tb_store store, va_t va);
    int bytes;
    int low;
    bytes = 1 << int'(store.size);
    low = int'(va[2:0]);
    store.va[0] = va;
    store.data[0] = {$urandom(), $urandom()};
    store.data[1] = {$urandom(), $urandom()};
    if (low + bytes > GRANULE_BYTES) begin
      store.parts   = 2;
      store.mask[0] = 8'(((1 << (GRANULE_BYTES - low)) - 1) << low);
      store.va[1]   = {va[XLEN-1:3], 3'b000} + va_t'(GRANULE_BYTES);
      store.mask[1] = 8'((1 << (low + bytes - GRANULE_BYTES)) - 1);
    end else begin
      store.parts   = 1;
      store.mask[0] = 8'(((1 << bytes) - 1) << low);
      store.va[1]   = '0;
      store.mask[1] = '0;
    end
  endfunction

  function automatic void model_reset();
    stores.delete();
    left_parts.delete();
    head_seq   = 0;
    commit_seq = 0;
    tail_seq   = 0;
    for (int walk = 0; walk < 4; walk++) walk_active[walk] = 1'b0;
    for (int slot = 0; slot < SLICES; slot++) begin
      expect_release_valid[slot] = 1'b0;
      expect_checks[slot].delete();
    end
  endfunction

  // Input drivers

  function automatic void idle_inputs();
    dispatch_valid = 1'b0;
    dispatch = '0;
    e3 = '0;
    replay_ready = '0;
    walk_done_valid = 1'b0;
    walk_done_id = '0;
    walk_done_fault = 1'b0;
    walk_done_access = 1'b0;
    commit_stores = '0;
    drain_ready = 1'b0;
    wb_ready = '0;
    flush_valid = 1'b0;
    flush = '0;
  endfunction

  // Switch speculative store bypass now and then
  function automatic void random_ssbd();
    if (chance(p_ssbd_toggle)) ssbd = !ssbd;
  endfunction

  // Put one part of a store into E3 with the given translation outcome
  function automatic void put_store(int slot, tb_store store, int part, int outcome, int walk,
                                    logic [CAUSE_W-1:0] cause);
    e3[slot].valid = 1'b1;
    e3[slot].uop.kind = UOP_STORE;
    e3[slot].uop.size = store.size;
    e3[slot].uop.is_unsigned = 1'b0;
    e3[slot].uop.lq_id = store.lq_id;
    e3[slot].uop.sq_id = id_of(store.seq);
    e3[slot].uop.va = store.va[part];
    e3[slot].uop.mask = store.mask[part];
    e3[slot].uop.data = store.data[part];
    e3[slot].uop.split = store.parts == 2;
    e3[slot].uop.part = part[0];
    e3[slot].uop.skip_stb1 = store.skip_stb1;
    e3[slot].uop.nfs = store.nfs;
    e3[slot].uop.agu_fault = 1'b0;
    e3[slot].tlb = '0;
    e3[slot].tlb.walk_id = walk_id_t'($urandom_range(3, 0));
    e3[slot].tlb.pa = pa_t'({$urandom(), $urandom()});
    case (outcome)
      0: begin
        e3[slot].tlb.hit = 1'b1;
        e3[slot].tlb.pa  = pa_of(store.va[part]);
      end
      1: begin
        e3[slot].tlb.miss = 1'b1;
        e3[slot].tlb.walk_id = walk_id_t'(walk);
      end
      default: begin
        e3[slot].tlb.fault = 1'b1;
        e3[slot].tlb.cause = cause;
        e3[slot].uop.agu_fault = (outcome == 3);
      end
    endcase
  endfunction

  function automatic void put_load(int slot, va_t va, logic [GRANULE_BYTES-1:0] mask, int boundary,
                                   lq_id_t lq_id, bit translated);
    e3[slot].valid = 1'b1;
    e3[slot].uop = '0;
    e3[slot].uop.kind = UOP_LOAD;
    e3[slot].uop.size = SIZE_D;
    e3[slot].uop.lq_id = lq_id;
    e3[slot].uop.sq_id = id_of(boundary);
    e3[slot].uop.va = va;
    e3[slot].uop.mask = mask;
    e3[slot].tlb = '0;
    e3[slot].tlb.pa = pa_of(va);
    if (translated) begin
      e3[slot].tlb.hit = 1'b1;
    end else if (chance(50)) begin
      e3[slot].tlb.miss = 1'b1;
    end else begin
      e3[slot].tlb.fault = 1'b1;
      e3[slot].tlb.cause = CauseLoadPage;
    end
    e3[slot].hit = chance(50);

    // Take some bytes from STB1, mostly from the right store
    e3[slot].uop.skip_stb1 = chance(25);
    e3[slot].fwd = '0;
    if (!e3[slot].uop.skip_stb1 && chance(50)) begin
      for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
        int youngest;
        if (!mask[byte_index] || !chance(70)) continue;
        youngest = youngest_covering(pa_of(va) >> 3, 8'(1 << byte_index), boundary);
        e3[slot].fwd.stb1[byte_index] = 1'b1;
        if (youngest >= 0 && chance(85)) begin
          e3[slot].fwd.sq_id[byte_index] = id_of(youngest);
        end else if (youngest > head_seq && chance(50)) begin
          e3[slot].fwd.sq_id[byte_index] = id_of($urandom_range(youngest - 1, head_seq));
        end else begin
          e3[slot].fwd.sq_id[byte_index] = sq_id_t'($urandom());
        end
      end
    end
  endfunction

  // Random stimulus

  function automatic int committable();
    int count;
    count = 0;
    for (int seq = commit_seq; seq < tail_seq && count < COMMIT_STORES; seq++) begin
      if (!stores.exists(seq)) break;
      if (!stores[seq].completed || stores[seq].has_fault()) break;
      if (stores[seq].complete_cycle >= now) break;
      count++;
    end
    return count;
  endfunction

  function automatic logic [GRANULE_BYTES-1:0] random_mask();
    int bytes;
    int low;
    bytes = 1 << $urandom_range(3, 0);
    low   = $urandom_range(GRANULE_BYTES - bytes, 0);
    if (chance(30)) begin
      low   = $urandom_range(GRANULE_BYTES - 1, 0);
      bytes = $urandom_range(GRANULE_BYTES - low, 1);
    end
    return 8'(((1 << bytes) - 1) << low);
  endfunction

  function automatic void random_inputs();
    bit slot_used[SLICES];
    int commit_count;
    int flush_seq;
    int seqs[$];

    for (int slot = 0; slot < SLICES; slot++) slot_used[slot] = 1'b0;

    // Readiness of the bank side
    drain_ready = chance(p_drain_ready);
    for (int bank = 0; bank < Banks; bank++) begin
      wb_ready[bank] = chance(p_wb_ready);
      replay_ready[bank] = chance(p_replay_ready);
    end

    // Commit completed stores
    commit_count = 0;
    if (chance(p_commit)) commit_count = $urandom_range(committable(), 0);
    commit_stores = COMMIT_STORES'(commit_count);

    // Flush on an exception at the commit point, or at random
    flush_seq = -1;
    if (stores.exists(
            commit_seq + commit_count
        ) && stores[commit_seq+commit_count].completed &&
            stores[commit_seq+commit_count].has_fault() && chance(
            40
        )) begin
      flush_seq = commit_seq + commit_count;
    end else if (chance(p_flush)) begin
      flush_seq = $urandom_range(tail_seq, commit_seq + commit_count);
    end
    if (flush_seq >= 0) begin
      flush_valid = 1'b1;
      flush.sq_id = id_of(flush_seq);
      flush.lq_id = random_lq_id();
    end

    // Dispatch a group of up to four operations
    if (!flush_valid && dispatch_ready && chance(p_dispatch)) begin
      int next;
      next = tail_seq;
      dispatch_valid = 1'b1;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        dispatch.slot[slot].valid = chance(85);
        if (chance(p_store)) begin
          dispatch.slot[slot].op = chance(95) ? MEM_STORE : MEM_SC;
        end else begin
          case ($urandom_range(
              9, 0
          ))
            6: dispatch.slot[slot].op = MEM_LR;
            7: dispatch.slot[slot].op = MEM_AMO;
            8: dispatch.slot[slot].op = MEM_FENCE;
            9: dispatch.slot[slot].op = MEM_FENCE_TSO;
            default: dispatch.slot[slot].op = MEM_LOAD;
          endcase
        end
        dispatch.slot[slot].size = mem_size_e'($urandom_range(3, 0));
        dispatch.slot[slot].rob_id = rob_id_t'($urandom());
        dispatch.slot[slot].pc = {$urandom(), $urandom()};

        // Keep the ROB ids of stores in flight distinct
        if (dispatch.slot[slot].valid &&
            (dispatch.slot[slot].op == MEM_STORE || dispatch.slot[slot].op == MEM_SC)) begin
          dispatch.slot[slot].rob_id = rob_id_t'((next + n_resets * 64) * 5 + 17);
          next++;
        end
      end
    end

    // Return accepted replays to their bank two cycles later
    foreach (stores[seq]) begin
      for (int part = 0; part < stores[seq].parts; part++) begin
        if (stores[seq].state[part] == PART_IN_PIPE && stores[seq].pipe_cycle[part] == now) begin
          int bank;
          bank = stores[seq].pipe_bank[part];
          if (slot_used[bank]) fail("two replays return to one bank");
          slot_used[bank] = 1'b1;
          random_store_outcome(bank, stores[seq], part);
        end
      end
    end

    // Execute stores that have not run yet
    foreach (stores[seq]) begin
      if (!stores[seq].committed) seqs.push_back(seq);
    end
    seqs.shuffle();
    foreach (seqs[index]) begin
      tb_store store;
      store = stores[seqs[index]];
      for (int part = 0; part < store.parts; part++) begin
        int bank;
        bank = bank_of_va(store.va[part]);
        if (store.state[part] == PART_NOT_RUN && !slot_used[bank] && chance(p_execute)) begin
          slot_used[bank] = 1'b1;
          random_store_outcome(bank, store, part);
        end
      end
    end

    // Fill the other slots with loads
    for (int attempt = 0; attempt < SLICES; attempt++) begin
      va_t va;
      logic [GRANULE_BYTES-1:0] mask;
      int bank;
      int low_boundary;
      if (!chance(p_load)) continue;
      va   = random_va();
      mask = random_mask();
      if (chance(p_near)) near_address(va, mask);
      bank = bank_of_va(va);
      if (slot_used[bank]) continue;
      slot_used[bank] = 1'b1;
      low_boundary = commit_seq + commit_count;
      put_load(bank, va, mask, $urandom_range(tail_seq, low_boundary), random_lq_id(), chance(92));
    end

    // End one walk
    if (chance(p_walk_done)) begin
      int walks[$];
      for (int walk = 0; walk < 4; walk++) begin
        if (walk_active[walk]) walks.push_back(walk);
      end
      if (walks.size() > 0) begin
        walks.shuffle();
        walk_done_valid = 1'b1;
        walk_done_id = walk_id_t'(walks[0]);
        if (chance(p_walk_fault)) begin
          if (chance(50)) walk_done_fault = 1'b1;
          else walk_done_access = 1'b1;
        end
      end
    end
  endfunction

  // Pick a load address that meets a store in STB2 or one that has just left
  function automatic void near_address(inout va_t va, inout logic [GRANULE_BYTES-1:0] mask);
    int keys[$];
    foreach (stores[seq]) keys.push_back(seq);
    if (keys.size() == 0) return;
    keys.shuffle();
    begin
      tb_store store;
      int part;
      store = stores[keys[0]];
      part = $urandom_range(store.parts - 1, 0);
      va = {store.va[part][XLEN-1:3], 3'($urandom_range(7, 0))};
      if (chance(70)) mask = store.mask[part] | random_mask();
    end
  endfunction

  // Choose hit, miss or fault for a store part placed in E3
  function automatic void random_store_outcome(int slot, tb_store store, int part);
    int walk;
    if (chance(p_fault)) begin
      if (chance(20)) begin
        put_store(slot, store, part, 3, 0, CauseStorePage);
      end else begin
        put_store(slot, store, part, 2, 0, chance(50) ? CauseStorePage : CauseStoreAccess);
      end
      return;
    end
    if (chance(p_miss)) begin
      int walks[$];
      for (int index = 0; index < 4; index++) begin
        if (walk_active[index] || chance(50)) walks.push_back(index);
      end
      if (walks.size() > 0) begin
        walks.shuffle();
        walk = walks[0];
        walk_active[walk] = 1'b1;
        put_store(slot, store, part, 1, walk, '0);
        return;
      end
    end
    put_store(slot, store, part, 0, 0, '0);
  endfunction

  // Checks and model update, once a cycle after the inputs settle

  function automatic bit invisible(int seq, int part, int cycle);
    tb_store store;
    store = stores[seq];
    if (store.state[part] != PART_DONE || store.fault[part]) return 1'b0;
    if (store.known_cycle[part] >= cycle) return 1'b0;
    return store.left_cycle[part] < 0;
  endfunction

  // Youngest older store covering any of the bytes that the load cannot
  // see, in STB2 or among the stores that left in the previous cycle
  function automatic int youngest_covering(logic [PA_W-1:3] granule, logic [GRANULE_BYTES-1:0] mask,
                                           int boundary);
    int youngest;
    youngest = -1;
    foreach (stores[seq]) begin
      if (seq >= boundary) continue;
      for (int part = 0; part < stores[seq].parts; part++) begin
        if (invisible(
                seq, part, now
            ) && stores[seq].pa[part][PA_W-1:3] == granule &&
                (stores[seq].mask[part] & mask) != 0 && seq > youngest) begin
          youngest = seq;
        end
      end
    end
    foreach (left_parts[index]) begin
      if (left_parts[index].left_cycle >= now - 1 && left_parts[index].seq < boundary &&
          left_parts[index].granule == granule && (left_parts[index].mask & mask) != 0 &&
          left_parts[index].seq > youngest) begin
        youngest = left_parts[index].seq;
      end
    end
    return youngest;
  endfunction

  // A store has its address once each part is translated or has left
  function automatic bit addressed(int seq);
    tb_store store;
    store = stores[seq];
    for (int part = 0; part < store.parts; part++) begin
      if (store.left_cycle[part] >= 0 && store.left_cycle[part] < now) continue;
      if (store.state[part] != PART_DONE || store.fault[part] || store.known_cycle[part] >= now) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit in_window(int seq);
    foreach (left_parts[index]) begin
      if (left_parts[index].seq == seq && left_parts[index].left_cycle >= now - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected release and check result of a load in E3
  function automatic void model_check(int slot);
    logic [PA_W-1:3] granule;
    logic [GRANULE_BYTES-1:0] mask;
    int boundary;
    int hold;
    bit bytes_pass;
    bit any_stb1;
    bit any_unknown;
    tb_check_t result;
    granule = e3[slot].tlb.pa[PA_W-1:3];
    mask = e3[slot].uop.mask;
    boundary = -1;
    for (int seq = head_seq; seq <= tail_seq; seq++) begin
      if (id_of(seq) == e3[slot].uop.sq_id) boundary = seq;
    end
    if (boundary < 0) fail("load boundary outside the queue");

    // Apply the byte rule
    bytes_pass = 1'b1;
    any_stb1   = 1'b0;
    for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
      int youngest;
      if (!mask[byte_index]) continue;
      youngest = youngest_covering(granule, 8'(1 << byte_index), boundary);
      if (e3[slot].fwd.stb1[byte_index]) begin
        any_stb1 = 1'b1;
        if (youngest < 0 || e3[slot].fwd.sq_id[byte_index] != id_of(youngest)) bytes_pass = 1'b0;
      end else if (youngest >= 0) begin
        bytes_pass = 1'b0;
      end
    end

    // Find the store to wait on, under SSBD also one without an address
    hold = youngest_covering(granule, mask, boundary);
    any_unknown = 1'b0;
    foreach (stores[seq]) begin
      if (seq >= boundary) continue;
      if (!addressed(seq)) begin
        any_unknown = 1'b1;
        if (ssbd && seq > hold) hold = seq;
      end
    end

    expect_release_valid[slot] = 1'b1;
    expect_release[slot] = ssbd ?
        (youngest_covering(granule, mask, boundary) < 0 && !any_unknown && !any_stb1) :
        (youngest_covering(granule, mask, boundary) < 0 || any_stb1);

    result.due = now + 3;
    result.lq_id = e3[slot].uop.lq_id;
    result.wait_seq = hold;
    if (e3[slot].uop.skip_stb1) begin
      result.wait_store = hold >= 0;
    end else if (!bytes_pass) begin
      result.wait_store = 1'b0;
    end else begin
      result.wait_store = (hold >= 0) && ssbd;
    end
    result.pass = (e3[slot].uop.skip_stb1 || bytes_pass) && !result.wait_store;
    if (!(flush_valid && !lq_is_older(result.lq_id, flush.lq_id))) begin
      expect_checks[slot].push_back(result);
    end

    if (!result.pass && !result.wait_store) n_fails++;
    if (result.pass && any_stb1) n_stb1_pass++;
    if (result.wait_store && e3[slot].uop.skip_stb1) n_skip_waits++;
    if (result.wait_store && ssbd && !e3[slot].uop.skip_stb1) n_ssbd_holds++;
    n_modelled++;
    if (ssbd) n_checks_ssbd++;
    if (expect_release[slot] && ssbd) n_released_ssbd++;
    if (expect_release[slot] && !ssbd) n_released++;
    if (result.wait_store && hold >= 0 && in_window(hold)) n_window_waits++;
  endfunction

  function automatic csl_store_commit_t record_of(tb_store store, int part);
    csl_store_commit_t record;
    record.sq_id = id_of(store.seq);
    record.pa = store.pa[part];
    record.alias_bits = alias_of_va(store.va[part]);
    record.mask = store.mask[part];
    record.data = store.data[part];
    record.barrier = 1'b0;
    return record;
  endfunction

  function automatic void check_outputs();
    // Readiness, visibility and emptiness from the state at the start of the cycle
    if (now > reset_cycle + 1 && dispatch_ready != ((Depth - (tail_seq - head_seq)) >= 4)) begin
      fail($sformatf("dispatch_ready %0d with %0d stores held", dispatch_ready, tail_seq - head_seq
           ));
    end
    if (visible_sq_id != id_of(head_seq)) begin
      fail($sformatf("visible_sq_id %0h, expected %0h", visible_sq_id, id_of(head_seq)));
    end
    if (empty != (stores.size() == 0)) fail($sformatf("empty %0d", empty));

    // Identifiers given at dispatch
    begin
      int next;
      next = tail_seq;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (dispatch.slot[slot].valid && dispatch_sq_id[slot] != id_of(next)) begin
          fail($sformatf(
               "dispatch slot %0d id %0h, expected %0h", slot, dispatch_sq_id[slot], id_of(next)));
        end
        if (dispatch.slot[slot].valid &&
            (dispatch.slot[slot].op == MEM_STORE || dispatch.slot[slot].op == MEM_SC)) begin
          next++;
        end
      end
    end

    // Releases due this cycle
    for (int slot = 0; slot < SLICES; slot++) begin
      if (release_valid[slot] != expect_release_valid[slot] ||
          (expect_release_valid[slot] && release_data[slot] != expect_release[slot])) begin
        fail($sformatf(
             "release[%0d] valid %0d value %0d, expected valid %0d value %0d",
             slot,
             release_valid[slot],
             release_data[slot],
             expect_release_valid[slot],
             expect_release[slot]
             ));
      end
    end

    // Drop the checks that a flush removes before they are due
    if (flush_valid) begin
      for (int slot = 0; slot < SLICES; slot++) begin
        tb_check_t kept[$];
        foreach (expect_checks[slot][index]) begin
          if (expect_checks[slot][index].due <= now || lq_is_older(
                  expect_checks[slot][index].lq_id, flush.lq_id
              )) begin
            kept.push_back(expect_checks[slot][index]);
          end
        end
        expect_checks[slot] = kept;
      end
    end

    // Check results due this cycle
    for (int slot = 0; slot < SLICES; slot++) begin
      bit due;
      tb_check_t expected;
      due = expect_checks[slot].size() > 0 && expect_checks[slot][0].due == now;
      if (check_rsp_valid[slot] != due) begin
        fail($sformatf("check_rsp_valid[%0d] %0d, expected %0d", slot, check_rsp_valid[slot], due));
      end
      if (due) begin
        expected = expect_checks[slot].pop_front();
        n_checks++;
        if (check_rsp[slot].lq_id != expected.lq_id || check_rsp[slot].pass != expected.pass ||
            check_rsp[slot].wait_store != expected.wait_store ||
            (expected.wait_store && check_rsp[slot].wait_sq_id != id_of(
                expected.wait_seq
            ))) begin
          fail($sformatf(
               "check slot %0d: lq %0h pass %0d wait %0d id %0h, expected pass %0d wait %0d id %0h",
               slot,
               check_rsp[slot].lq_id,
               check_rsp[slot].pass,
               check_rsp[slot].wait_store,
               check_rsp[slot].wait_sq_id,
               expected.pass,
               expected.wait_store,
               id_of(
                   expected.wait_seq
               )
               ));
        end
        if (expected.wait_store) n_waits++;
      end
    end

    // Completions
    for (int slot = 0; slot < SLICES; slot++) begin
      if (complete[slot].valid) begin
        int seq;
        tb_store store;
        int part;
        seq = -1;
        foreach (stores[key]) begin
          if (stores[key].expect_complete && !stores[key].completed &&
              stores[key].rob_id == complete[slot].rob_id) begin
            seq = key;
          end
        end
        if (seq < 0) fail($sformatf("unexpected completion of rob %0h", complete[slot].rob_id));
        store = stores[seq];
        part  = store.fault_part();
        if (store.expect_exact && (now != store.due || !store.slots[slot])) begin
          fail($sformatf(
               "store %0d completed in cycle %0d slot %0d, expected cycle %0d slots %b",
               seq,
               now,
               slot,
               store.due,
               store.slots
               ));
        end
        if (complete[slot].exception != store.has_fault() ||
            (store.has_fault() && complete[slot].cause != store.cause[part]) ||
            complete[slot].tval != store.va[part]) begin
          fail($sformatf(
               "store %0d completion exception %0d cause %0d tval %0h",
               seq,
               complete[slot].exception,
               complete[slot].cause,
               complete[slot].tval
               ));
        end
        store.completed = 1'b1;
        store.complete_cycle = now;
      end
    end
    foreach (stores[seq]) begin
      if (stores[seq].expect_complete && !stores[seq].completed && now >= stores[seq].due +
          (stores[seq].expect_exact ? 0 : CompleteBound)) begin
        fail($sformatf("store %0d has not completed", seq));
      end
    end

    // Replays offered to the banks
    for (int bank = 0; bank < Banks; bank++) begin
      if (replay_valid[bank]) begin
        int seq;
        int part;
        tb_store store;
        seq = find_seq(replay_uop[bank].sq_id);
        if (seq < 0) fail($sformatf("replay of a store not held, id %0h", replay_uop[bank].sq_id));
        store = stores[seq];
        part  = (store.parts == 2) ? int'(replay_uop[bank].part) : 0;
        if (store.state[part] != PART_READY) fail($sformatf("replay of store %0d not due", seq));
        if (replay_uop[bank].kind != UOP_STORE || replay_uop[bank].va != store.va[part] ||
            replay_uop[bank].mask != store.mask[part] ||
            replay_uop[bank].data != store.data[part] ||
            replay_uop[bank].split != (store.parts == 2) ||
            replay_uop[bank].size != store.size || replay_uop[bank].lq_id != store.lq_id ||
            replay_uop[bank].nfs != store.nfs || replay_uop[bank].skip_stb1 != store.skip_stb1 ||
            replay_uop[bank].agu_fault || bank_of_va(
                store.va[part]
            ) != bank) begin
          fail($sformatf("replay of store %0d part %0d carries wrong fields", seq, part));
        end
      end
    end
    foreach (stores[seq]) begin
      for (int part = 0; part < stores[seq].parts; part++) begin
        if (stores[seq].state[part] == PART_READY &&
            now > stores[seq].ready_cycle[part] + ReplayBound) begin
          fail($sformatf("store %0d part %0d waits too long for its replay", seq, part));
        end
      end
    end

    check_write_out();
  endfunction

  // Parts leave in program order into the drain and their write buffer
  function automatic void check_write_out();
    int seq_of_slot[COMMIT_STORES];
    int part_of_slot[COMMIT_STORES];
    bit go[COMMIT_STORES];
    logic [SLICES-1:0] targets[COMMIT_STORES];
    logic [SLICES-1:0] expect_wb;
    int found;

    found = 0;
    for (int seq = head_seq; seq < tail_seq && found < COMMIT_STORES; seq++) begin
      for (int part = 0; part < stores[seq].parts && found < COMMIT_STORES; part++) begin
        if (stores[seq].left_cycle[part] < 0) begin
          seq_of_slot[found]  = seq;
          part_of_slot[found] = part;
          found++;
        end
      end
    end

    expect_wb = '0;
    for (int slot = 0; slot < COMMIT_STORES; slot++) begin
      go[slot] = 1'b0;
      targets[slot] = '0;
      if (slot < found) begin
        tb_store store;
        store = stores[seq_of_slot[slot]];
        targets[slot] = SLICES'(1) << bank_of_va(store.va[part_of_slot[slot]]);
        go[slot] = store.committed && drain_ready &&
            ((targets[slot] & ~wb_ready) == '0) && (slot == 0 || go[0]) &&
            (slot == 0 || (targets[0] & targets[slot]) == '0);
        if (drain_valid[slot] && (!store.committed || drain[slot] != record_of(
                store, part_of_slot[slot]
            ))) begin
          fail($sformatf("drain slot %0d offers a wrong or uncommitted store %0d", slot, store.seq
               ));
        end
        if (go[slot]) expect_wb |= targets[slot];
      end
      if (slot >= found && drain_valid[slot])
        fail($sformatf("drain slot %0d offers nothing", slot));
      if ((drain_valid[slot] && drain_ready) != go[slot]) begin
        fail($sformatf(
             "drain slot %0d fire %0d, expected %0d",
             slot,
             drain_valid[slot] && drain_ready,
             go[slot]
             ));
      end
    end
    if ((wb_valid & wb_ready) != expect_wb) begin
      fail($sformatf("write buffers fire %b, expected %b", wb_valid & wb_ready, expect_wb));
    end
    for (int slot = 0; slot < COMMIT_STORES; slot++) begin
      if (go[slot]) begin
        tb_store store;
        int bank;
        store = stores[seq_of_slot[slot]];
        bank  = bank_of_va(store.va[part_of_slot[slot]]);
        if (wb[bank] != record_of(store, part_of_slot[slot])) begin
          fail($sformatf("write buffer %0d carries the wrong record for store %0d", bank, store.seq
               ));
        end
        store.left_cycle[part_of_slot[slot]] = now;
        left_parts.push_back('{seq: store.seq, left_cycle: now,
                             granule: store.pa[part_of_slot[slot]][PA_W-1:3],
                             mask: store.mask[part_of_slot[slot]]});
        n_left++;
      end
    end
  endfunction

  // Resolve a part and note how its store completes
  function automatic void resolve(tb_store store, int part, bit fault, logic [CAUSE_W-1:0] cause,
                                  int slot);
    store.state[part] = PART_DONE;
    store.fault[part] = fault;
    store.cause[part] = cause;
    if (fault) n_faults++;
    if (slot >= 0) store.resolved_slots[slot] = 1'b1;
    else store.resolved_by_walk = 1'b1;
  endfunction

  function automatic void update_model();
    int commit_count;
    int keys[$];

    // Replays taken by the banks
    for (int bank = 0; bank < Banks; bank++) begin
      if (replay_valid[bank] && replay_ready[bank]) begin
        int seq;
        int part;
        seq = find_seq(replay_uop[bank].sq_id);
        part = (stores[seq].parts == 2) ? int'(replay_uop[bank].part) : 0;
        stores[seq].state[part] = PART_IN_PIPE;
        stores[seq].pipe_bank[part] = bank;
        stores[seq].pipe_cycle[part] = now + 2;
        n_replays++;
      end
    end

    // Stores in E3
    foreach (stores[seq]) begin
      stores[seq].resolved_slots   = '0;
      stores[seq].resolved_by_walk = 1'b0;
    end
    for (int slot = 0; slot < SLICES; slot++) begin
      if (e3[slot].valid && e3[slot].uop.kind == UOP_STORE) begin
        int seq;
        int part;
        tb_store store;
        seq = find_seq(e3[slot].uop.sq_id);
        store = stores[seq];
        part = int'(e3[slot].uop.part);
        store.pa[part] = e3[slot].tlb.pa;
        if (store.parts == 2) n_splits++;
        if (e3[slot].tlb.fault) begin
          resolve(store, part, 1'b1, e3[slot].tlb.cause, slot);
        end else if (e3[slot].tlb.miss) begin
          if (walk_done_valid && walk_done_id == e3[slot].tlb.walk_id) begin
            n_same_cycle_walks++;
            if (walk_done_fault || walk_done_access) begin
              resolve(store, part, 1'b1, walk_done_access ? CauseStoreAccess : CauseStorePage,
                      slot);
            end else begin
              store.state[part] = PART_READY;
              store.ready_cycle[part] = now;
            end
          end else begin
            store.state[part] = PART_WALK;
            store.walk[part]  = int'(e3[slot].tlb.walk_id);
          end
        end else begin
          resolve(store, part, 1'b0, '0, slot);
          store.known_cycle[part] = now;
        end
      end
    end

    // Walks that end
    if (walk_done_valid) begin
      walk_active[walk_done_id] = 1'b0;
      foreach (stores[seq]) begin
        for (int part = 0; part < stores[seq].parts; part++) begin
          if (stores[seq].state[part] == PART_WALK &&
              stores[seq].walk[part] == int'(walk_done_id)) begin
            if (walk_done_fault || walk_done_access) begin
              resolve(stores[seq], part, 1'b1, walk_done_access ? CauseStoreAccess : CauseStorePage,
                      -1);
            end else begin
              stores[seq].state[part] = PART_READY;
              stores[seq].ready_cycle[part] = now;
            end
          end
        end
      end
    end

    // Expect a completion for every store resolved in this cycle
    foreach (stores[seq]) begin
      tb_store store;
      store = stores[seq];
      if (store.resolved() && !store.expect_complete &&
          (store.resolved_slots != '0 || store.resolved_by_walk)) begin
        store.expect_complete = 1'b1;
        store.expect_exact = !store.resolved_by_walk;
        store.slots = store.resolved_slots;
        store.due = now + 3;
        if (store.resolved_by_walk) n_pending_completes++;
      end
    end

    // Commits
    commit_count = int'(commit_stores);
    for (int step = 0; step < commit_count; step++) begin
      if (!stores.exists(
              commit_seq
          ) || !stores[commit_seq].completed || stores[commit_seq].has_fault()) begin
        fail("commit of a store that has not completed");
      end
      stores[commit_seq].committed = 1'b1;
      commit_seq++;
      n_committed++;
    end

    // Drop the stores that have fully left
    while (stores.exists(
        head_seq
    ) && stores[head_seq].all_left()) begin
      stores.delete(head_seq);
      head_seq++;
    end
    while (left_parts.size() > 0 && left_parts[0].left_cycle < now - 2) begin
      void'(left_parts.pop_front());
    end

    // Flush back to the given store
    if (flush_valid) begin
      int flush_seq;
      flush_seq = -1;
      for (int seq = commit_seq; seq <= tail_seq; seq++) begin
        if (id_of(seq) == flush.sq_id) flush_seq = seq;
      end
      if (flush_seq < 0) fail("flush outside the uncommitted stores");
      for (int seq = flush_seq; seq < tail_seq; seq++) stores.delete(seq);
      tail_seq = flush_seq;
      n_flushes++;
    end

    // Dispatch
    if (dispatch_valid) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (dispatch.slot[slot].valid &&
            (dispatch.slot[slot].op == MEM_STORE || dispatch.slot[slot].op == MEM_SC)) begin
          tb_store store;
          store = new(tail_seq);
          store.rob_id = dispatch.slot[slot].rob_id;
          store.size = dispatch.slot[slot].size;
          store.lq_id = random_lq_id();
          store.nfs = chance(30);
          store.skip_stb1 = chance(10);
          shape_store(store, random_va());
          stores[tail_seq] = store;
          if (tail_seq > 0 && id_of(tail_seq) [SQ_IDX_W-1:0] == '0) n_wraps++;
          tail_seq++;
          n_dispatched++;
        end
      end
    end
    if (Depth - (tail_seq - head_seq) < 4) n_full++;
  endfunction

  // Cycle engine

  // The stimulus drives the inputs right after the falling edge and the
  // monitor checks and updates the model one time step later.
  bit monitor_on;

  function automatic void monitor_cycle();
    check_outputs();
    for (int slot = 0; slot < SLICES; slot++) expect_release_valid[slot] = 1'b0;
    for (int slot = 0; slot < SLICES; slot++) begin
      if (e3[slot].valid && e3[slot].uop.kind == UOP_LOAD && e3[slot].tlb.hit &&
          !e3[slot].tlb.fault && !e3[slot].uop.agu_fault) begin
        model_check(slot);
      end
    end
    update_model();
  endfunction

  always @(negedge clk_i) begin
    if (monitor_on) begin
      #1;
      monitor_cycle();
    end
  end

  task automatic begin_cycle();
    @(negedge clk_i);
    now++;
    idle_inputs();
  endtask

  task automatic end_cycle();
    #2;
  endtask

  // Run random cycles, or until STB2 is empty when asked
  task automatic random_cycles(int count, bit until_empty = 1'b0);
    for (int cycle = 0; cycle < count; cycle++) begin
      if (until_empty && stores.size() == 0) break;
      begin_cycle();
      random_inputs();
      random_ssbd();
      end_cycle();
    end
  endtask

  // Hold reset for a few cycles while checking that nothing is offered
  task automatic apply_reset(int cycles);
    begin_cycle();
    #2;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk_i);
      now++;
      idle_inputs();
      drain_ready = 1'b1;
      wb_ready = '1;
      #1;
      if (dispatch_ready || |replay_valid || |check_rsp_valid || |release_valid || |drain_valid ||
          |wb_valid) begin
        fail("an output offers a transfer during reset");
      end
      for (int slot = 0; slot < SLICES; slot++) begin
        if (complete[slot].valid) fail("completion during reset");
      end
    end
    #2;
    rst_n = 1'b1;
    model_reset();
    monitor_on  = 1'b1;
    reset_cycle = now;
    n_resets++;
  endtask

  function automatic void set_knobs(int dispatch_rate, int execute_rate, int commit_rate,
                                    int ready_rate, int miss_rate, int fault_rate, int flush_rate);
    p_dispatch = dispatch_rate;
    p_store = 55;
    p_execute = execute_rate;
    p_load = 60;
    p_miss = miss_rate;
    p_fault = fault_rate;
    p_walk_done = 20;
    p_walk_fault = 15;
    p_commit = commit_rate;
    p_drain_ready = ready_rate;
    p_wb_ready = ready_rate;
    p_replay_ready = 60;
    p_flush = flush_rate;
    p_near = 50;
    p_ssbd_toggle = 2;
  endfunction

  function automatic void report(string phase);
    $display("%s: %s cycle %0d: dispatched %0d committed %0d left %0d held %0d", Name, phase, now,
             n_dispatched, n_committed, n_left, tail_seq - head_seq);
    $display("%s: %s checks %0d waits %0d (window %0d) replays %0d flushes %0d faults %0d", Name,
             phase, n_checks, n_waits, n_window_waits, n_replays, n_flushes, n_faults);
    $display("%s: %s fails %0d STB1 passes %0d skip waits %0d SSBD holds %0d", Name, phase,
             n_fails, n_stb1_pass, n_skip_waits, n_ssbd_holds);
    $display("%s: %s data released in cycle 4: %0d of %0d loads without SSBD, %0d of %0d with SSBD",
             Name, phase, n_released, n_modelled - n_checks_ssbd, n_released_ssbd, n_checks_ssbd);
  endfunction

  // Directed sequence with literal expectations

  task automatic directed_load(va_t va, logic [GRANULE_BYTES-1:0] mask, int boundary, lq_id_t lq_id,
                               bit skip_stb1, csl_fwd_t fwd);
    begin_cycle();
    put_load(bank_of_va(va), va, mask, boundary, lq_id, 1'b1);
    e3[bank_of_va(va)].uop.skip_stb1 = skip_stb1;
    e3[bank_of_va(va)].fwd = fwd;
    end_cycle();
  endtask

  // Look at the result that leaves C4 the given number of cycles later
  task automatic directed_result(string what, int cycles, bit pass, bit wait_store,
                                 sq_id_t wait_sq_id);
    int slot;
    slot = bank_of_va(64'h0000_0010_0000_0100);
    for (int cycle = 1; cycle < cycles; cycle++) begin
      begin_cycle();
      end_cycle();
    end
    begin_cycle();
    #1;
    if (!check_rsp_valid[slot] || check_rsp[slot].pass != pass ||
        check_rsp[slot].wait_store != wait_store ||
        (wait_store && check_rsp[slot].wait_sq_id != wait_sq_id)) begin
      fail($sformatf("directed check of %s", what));
    end
    end_cycle();
  endtask

  task automatic directed();
    va_t base;
    tb_store first;
    tb_store second;
    tb_store third;

    // Right after reset a dispatch may wait one cycle for readiness
    begin_cycle();
    end_cycle();

    // Dispatch store, load, store, store and read back the identifiers
    begin_cycle();
    if (!dispatch_ready) fail("not ready after reset");
    dispatch_valid = 1'b1;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      dispatch.slot[slot].valid  = 1'b1;
      dispatch.slot[slot].rob_id = rob_id_t'(slot + 1);
    end
    dispatch.slot[0].op   = MEM_STORE;
    dispatch.slot[0].size = SIZE_W;
    dispatch.slot[1].op   = MEM_LOAD;
    dispatch.slot[1].size = SIZE_D;
    dispatch.slot[2].op   = MEM_STORE;
    dispatch.slot[2].size = SIZE_D;
    dispatch.slot[3].op   = MEM_SC;
    dispatch.slot[3].size = SIZE_W;
    #1;
    if (dispatch_sq_id[0] != 8'h00 || dispatch_sq_id[1] != 8'h01 || dispatch_sq_id[2] != 8'h01 ||
        dispatch_sq_id[3] != 8'h02) begin
      fail("directed dispatch identifiers");
    end
    end_cycle();

    // Place the stores: words at 0x00 and 0x04 of one granule, a double elsewhere
    base   = 64'h0000_0010_0000_0100;
    first  = stores[0];
    second = stores[1];
    third  = stores[2];
    shape_store(first, base);
    shape_store(second, base + 64'h40);
    shape_store(third, base + 64'h4);

    begin_cycle();
    put_store(bank_of_va(first.va[0]), first, 0, 0, 0, '0);
    put_store(bank_of_va(second.va[0]), second, 0, 0, 0, '0);
    end_cycle();
    begin_cycle();
    put_store(bank_of_va(third.va[0]), third, 0, 0, 0, '0);
    end_cycle();

    // Check loads against the known stores
    directed_load(base, 8'hFF, 3, 9'h010, 1'b1, '0);
    directed_result("whole granule", 3, 1'b0, 1'b1, 8'h02);
    directed_load(base, 8'h0F, 1, 9'h011, 1'b1, '0);
    directed_result("behind the first store", 3, 1'b0, 1'b1, 8'h00);
    directed_load(base, 8'hF0, 2, 9'h012, 1'b1, '0);
    directed_result("disjoint bytes", 3, 1'b1, 1'b0, 8'h00);

    // Without skip_stb1 a cache byte behind a store fails, STB1 bytes pass
    directed_load(base, 8'h0F, 3, 9'h015, 1'b0, '0);
    directed_result("cache bytes behind a store", 3, 1'b0, 1'b0, 8'h00);
    begin
      csl_fwd_t fwd;
      fwd = '0;
      fwd.stb1 = 8'hF0;
      for (int byte_index = 4; byte_index < 8; byte_index++) fwd.sq_id[byte_index] = 8'h02;
      directed_load(base, 8'hF0, 3, 9'h016, 1'b0, fwd);
      directed_result("STB1 bytes of the youngest store", 3, 1'b1, 1'b0, 8'h00);
      for (int byte_index = 4; byte_index < 8; byte_index++) fwd.sq_id[byte_index] = 8'h00;
      directed_load(base, 8'hF0, 3, 9'h017, 1'b0, fwd);
      directed_result("STB1 bytes of an older store", 3, 1'b0, 1'b0, 8'h00);
    end

    // Commit the first two, let them leave, and check the window
    begin_cycle();
    commit_stores = 2'd2;
    end_cycle();
    begin_cycle();
    drain_ready = 1'b1;
    wb_ready = '1;
    #1;
    if (drain_valid != 2'b11 || drain[0].sq_id != 8'h00 || drain[1].sq_id != 8'h01) begin
      fail("directed write-out of two stores");
    end
    end_cycle();
    begin_cycle();
    if (visible_sq_id != 8'h02) fail("directed visible identifier");
    put_load(bank_of_va(base), base, 8'h0F, 2, 9'h013, 1'b1);
    e3[bank_of_va(base)].uop.skip_stb1 = 1'b1;
    e3[bank_of_va(base)].fwd = '0;
    end_cycle();
    directed_load(base, 8'h0F, 2, 9'h014, 1'b1, '0);
    directed_result("against the window", 2, 1'b0, 1'b1, 8'h00);
    directed_result("after the window", 1, 1'b1, 1'b0, 8'h00);
    directed_high_pa(base);
    directed_ssbd(base);
    $display("%s: directed sequence passed", Name);
  endtask

  // Let a store with PA bit 55 set leave and load from both halves of the PA space
  task automatic directed_high_pa(va_t base);
    localparam pa_t HighPa = pa_t'(1) << (PA_W - 1);
    tb_store fourth;
    va_t va;
    va_t other;
    int slot;

    // Dispatch one more store
    begin_cycle();
    dispatch_valid = 1'b1;
    dispatch.slot[0].valid = 1'b1;
    dispatch.slot[0].op = MEM_STORE;
    dispatch.slot[0].size = SIZE_W;
    dispatch.slot[0].rob_id = rob_id_t'(5);
    end_cycle();

    // Translate it with PA bit 55 set
    fourth = stores[3];
    va = base + 64'hC0;
    other = base + 64'h200;
    slot = bank_of_va(va);
    shape_store(fourth, va);
    begin_cycle();
    put_store(slot, fourth, 0, 0, 0, '0);
    e3[slot].tlb.pa = pa_of(va) | HighPa;
    end_cycle();

    // Wait for its completion
    for (int cycle = 0; cycle < 4; cycle++) begin
      begin_cycle();
      end_cycle();
    end

    // Commit the last two stores and let them leave
    begin_cycle();
    commit_stores = 2'd2;
    end_cycle();
    begin_cycle();
    drain_ready = 1'b1;
    wb_ready = '1;
    end_cycle();
    if (fourth.left_cycle[0] != now) fail("directed store with PA bit 55 did not leave");

    // Load the same granule with and without PA bit 55
    begin_cycle();
    put_load(slot, va, 8'h0F, 4, 9'h020, 1'b1);
    e3[slot].uop.skip_stb1 = 1'b1;
    e3[slot].fwd = '0;
    e3[slot].tlb.pa = pa_of(va) | HighPa;
    put_load(bank_of_va(other), other, 8'h0F, 4, 9'h021, 1'b1);
    e3[bank_of_va(other)].uop.skip_stb1 = 1'b1;
    e3[bank_of_va(other)].fwd = '0;
    e3[bank_of_va(other)].tlb.pa = pa_of(va) & ~HighPa;
    end_cycle();
    if (!expect_checks[slot][$].wait_store || expect_checks[slot][$].wait_seq != 3) begin
      fail("directed load with PA bit 55 does not meet the window in the model");
    end
    for (int cycle = 0; cycle < 4; cycle++) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  // Time the data release under SSBD, and hold back STB1 bytes
  task automatic directed_ssbd(va_t base);
    int slot;
    int e3_cycle;
    int latency;
    csl_fwd_t fwd;

    ssbd = 1'b1;
    slot = bank_of_va(base + 64'h200);
    begin_cycle();
    put_load(slot, base + 64'h200, 8'hFF, tail_seq, 9'h022, 1'b1);
    e3[slot].hit = 1'b1;
    e3[slot].uop.skip_stb1 = 1'b0;
    e3[slot].fwd = '0;
    e3_cycle = now;
    end_cycle();
    if (!expect_release[slot]) fail("directed SSBD load is not expected to release");
    latency = -1;
    for (int cycle = 0; cycle < 4; cycle++) begin
      begin_cycle();
      #1;
      if (latency < 0 && release_valid[slot] && release_data[slot]) latency = 3 + now - e3_cycle;
      end_cycle();
    end
    if (latency != 4) fail($sformatf("load-to-use with SSBD on is %0d cycles", latency));
    $display("%s: load-to-use with SSBD on: %0d cycles from issue", Name, latency);

    // A byte from STB1 keeps the data back under SSBD
    fwd = '0;
    fwd.stb1 = 8'h01;
    fwd.sq_id[0] = 8'h05;
    begin_cycle();
    put_load(slot, base + 64'h200, 8'hFF, tail_seq, 9'h023, 1'b1);
    e3[slot].hit = 1'b1;
    e3[slot].uop.skip_stb1 = 1'b0;
    e3[slot].fwd = fwd;
    end_cycle();
    if (expect_release[slot]) fail("directed SSBD load with an STB1 byte is expected to release");
    for (int cycle = 0; cycle < 4; cycle++) begin
      begin_cycle();
      end_cycle();
    end
    ssbd = 1'b0;
  endtask

  // Test sequence

  initial begin
    int unsigned seed;
    done_o = 1'b0;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    now = 0;
    reset_cycle = 0;
    idle_inputs();
    ssbd = 1'b0;
    model_reset();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 7919 + SeedOffset));
    $display("%s: %0d entries, %0d banks, seed %0d", Name, Depth, Cfg.banks, seed);

    apply_reset(4);
    directed();

    set_knobs(50, 40, 60, 80, 10, 3, 1);
    random_cycles(RandomCycles);
    report("balanced");

    // Fill the queue behind a stalled write-out
    set_knobs(90, 40, 20, 5, 5, 1, 0);
    random_cycles(RandomCycles / 4);
    report("fill");

    // Run with many misses, faults and flushes
    set_knobs(50, 50, 60, 70, 40, 10, 6);
    random_cycles(RandomCycles / 2);
    report("misses");

    // Reset in the middle of traffic and start again at once
    apply_reset(3);
    set_knobs(70, 50, 70, 90, 10, 3, 2);
    random_cycles(RandomCycles / 2);
    report("restart");

    // Drain everything that is left
    set_knobs(0, 80, 100, 100, 5, 0, 0);
    p_walk_done  = 60;
    p_walk_fault = 0;
    random_cycles(5000, 1'b1);

    // Let the checks in flight leave C4, then stop the monitor
    for (int cycle = 0; cycle < 4; cycle++) begin
      begin_cycle();
      end_cycle();
    end
    report("drain");
    if (stores.size() != 0 || !empty) fail("stores left after the drain phase");

    // Every feature must have been reached
    $display("%s: splits %0d same-cycle walks %0d wraps %0d full %0d walk completions %0d", Name,
             n_splits, n_same_cycle_walks, n_wraps, n_full, n_pending_completes);
    if (n_waits == 0 || n_window_waits == 0 || n_replays == 0 || n_flushes == 0 ||
        n_fails == 0 || n_stb1_pass == 0 || n_skip_waits == 0 || n_ssbd_holds == 0 ||
        n_faults == 0 || n_splits == 0 || n_same_cycle_walks == 0 || n_wraps < 2 ||
        n_full == 0 || n_pending_completes == 0 || n_resets < 2) begin
      fail("a feature was not reached by the stimulus");
    end
    monitor_on = 1'b0;
    done_o = 1'b1;
  end

endmodule
