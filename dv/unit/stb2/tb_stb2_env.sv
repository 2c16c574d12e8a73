// STB2 stimulus and scoreboard

module tb_stb2_env
  import csl_pkg::*;
  import tb_stb2_model_pkg::*;
  import tb_stb2_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgA,
    parameter csl_bank_map_e BankMap = MAP_FULL,
    parameter bit SwitchMap = 1'b0,
    parameter int unsigned SeedOffset = 0,
    parameter string Name = "stb2",
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int Depth = int'(Cfg.stb2_entries);
  localparam int Banks = (BankMap == MAP_FENCED) ? 2 : int'(Cfg.banks);
  localparam int WbEntries = int'(Cfg.wb_entries);
  localparam int WbCreditW = $clog2(WbEntries + 1);

  // Device under test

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
  logic [SLICES-1:0][WbCreditW-1:0] wb_credit;
  sq_id_t visible_sq_id;
  logic empty;
  logic flush_valid;
  csl_flush_t flush;
  logic sc_done_valid;
  sq_id_t sc_done_sq_id;
  logic sc_done_success;
  logic replay_hold;
  int hold_left;
  logic hold_was_on;
  csl_bank_map_e bank_map;

  // The top level passes a group on only when every unit takes it
  assign dispatch_valid = dispatch_offer && dispatch_ready;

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
      .wb_credit_i       (wb_credit),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb),
      .wb_ready_i        (wb_ready),
      .visible_sq_id_o   (visible_sq_id),
      .empty_o           (empty),
      .flush_valid_i     (flush_valid),
      .flush_i           (flush),
      .bank_map_i        (bank_map),
      .replay_hold_i     (replay_hold),
      .sc_done_valid_i   (sc_done_valid),
      .sc_done_sq_id_i   (sc_done_sq_id),
      .sc_done_success_i (sc_done_success)
  );

  // Reference model and stimulus state

  stb2_model model;

  tb_store stores[int];
  int commit_seq;
  int tail_seq;
  int now;

  // Stores whose STB2 entries exist, which STB2 writes in the cycle after dispatch
  int settled_seq;
  int last_tail_seq;
  bit walk_active[4];
  int rob_counter;
  int lq_cursor;
  int n_resets;

  // Group held on the dispatch port until it is taken
  bit group_pending;
  csl_dispatch_t group;

  // Replays granted by the banks, back in E3 two cycles later
  typedef struct {
    int due;
    int bank;
    csl_uop_t uop;
  } tb_return_t;
  tb_return_t returns[$];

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
  int p_forward;
  int p_ssbd_toggle;
  int p_sc_decide;
  int p_hold;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int bank_of_va(va_t va);
    return (Banks == 4 && bank_map == MAP_FULL) ? int'(va[7:6]) : int'(va[6]);
  endfunction

  // The four alias pages of a VA share one physical page, and some frames have PA bit 55 set
  function automatic pa_t pa_of(va_t va);
    logic [PPN_W-1:0] frame;
    frame = PPN_W'(va[47:14] * 36'h0_9E37_79B1 + 36'h0_0012_3457);
    frame = {frame[PPN_W-1:2], 2'b00};
    return {frame, va[11:0]};
  endfunction

  // LQ ids come from a window behind a slowly moving cursor, so the ids of
  // loads in flight and of a flush are always less than the LQ depth apart
  function automatic lq_id_t lq_id_at(int position);
    lq_id_t id;
    int entries;
    entries = int'(Cfg.lq_entries);
    id[LQ_IDX_W-1:0] = LQ_IDX_W'(position % entries);
    id[LQ_ID_W-1] = ((position / entries) % 2) != 0;
    return id;
  endfunction

  function automatic lq_id_t random_lq_id();
    return lq_id_at(lq_cursor - $urandom_range(int'(Cfg.lq_entries) / 2 - 1, 0));
  endfunction

  function automatic lq_id_t flush_lq_id();
    return lq_id_at(lq_cursor + 1 - $urandom_range(int'(Cfg.lq_entries) / 2 - 2, 0));
  endfunction

  function automatic va_t random_va();
    va_t base;
    base = 64'h0000_0010_0000_0000;
    if (chance(5)) base = 64'h0000_7E00_0000_0000;
    if (chance(70)) return base + va_t'($urandom_range(511, 0));
    return base + va_t'($urandom_range(16383, 0));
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

  function automatic rob_id_t free_rob_id();
    bit used;
    rob_id_t rob;
    do begin
      rob = rob_id_t'(rob_counter * 5 + 17);
      rob_counter++;
      used = 1'b0;
      foreach (stores[seq]) if (stores[seq].rob_id == rob) used = 1'b1;
    end while (used);
    return rob;
  endfunction

  // Sequence number of a store id that the stimulus holds
  function automatic int find_seq(sq_id_t id);
    for (int seq = tail_seq; seq >= tail_seq - 2 * Depth + 1; seq--) begin
      if (model.id_of(seq) == id) return seq;
    end
    return -1;
  endfunction

  function automatic void stimulus_reset();
    stores.delete();
    returns.delete();
    commit_seq = 0;
    tail_seq = 0;
    settled_seq = 0;
    last_tail_seq = 0;
    group_pending = 1'b0;
    for (int walk = 0; walk < 4; walk++) walk_active[walk] = 1'b0;
  endfunction

  // Input drivers

  function automatic void idle_inputs();
    dispatch_offer = 1'b0;
    dispatch = '0;
    e3 = '0;
    replay_ready = '0;
    walk_done_valid = 1'b0;
    walk_done_id = '0;
    walk_done_fault = 1'b0;
    walk_done_access = 1'b0;
    commit_stores = '0;
    drain_ready = 1'b0;
    wb_ready = '1;
    wb_credit = '0;
    flush_valid = 1'b0;
    flush = '0;
    sc_done_valid = 1'b0;
    sc_done_sq_id = '0;
    sc_done_success = 1'b0;
    replay_hold = 1'b0;
  endfunction

  // Place one part of a store in E3: outcome 0 hit, 1 miss, 2 fault, 3 non-canonical
  function automatic void put_store(int slot, tb_store store, int part, int outcome, int walk,
                                    logic [CAUSE_W-1:0] cause);
    e3[slot] = '0;
    e3[slot].valid = 1'b1;
    e3[slot].uop.kind = UOP_STORE;
    e3[slot].uop.size = store.size;
    e3[slot].uop.lq_id = store.lq_id;
    e3[slot].uop.sq_id = model.id_of(store.seq);
    e3[slot].uop.va = store.va[part];
    e3[slot].uop.mask = store.mask[part];
    e3[slot].uop.data = store.data[part];
    e3[slot].uop.split = store.parts == 2;
    e3[slot].uop.part = part[0];
    e3[slot].uop.nfs = store.nfs;
    set_translation(slot, outcome, walk, cause);
  endfunction

  function automatic void set_translation(int slot, int outcome, int walk,
                                          logic [CAUSE_W-1:0] cause);
    e3[slot].tlb = '0;
    e3[slot].tlb.walk_id = walk_id_t'($urandom_range(3, 0));
    e3[slot].tlb.pa = pa_t'({$urandom(), $urandom()});
    e3[slot].uop.agu_fault = 1'b0;
    case (outcome)
      0: begin
        e3[slot].tlb.hit = 1'b1;
        e3[slot].tlb.pa  = pa_of(e3[slot].uop.va);
      end
      1: begin
        e3[slot].tlb.miss = 1'b1;
        e3[slot].tlb.walk_id = walk_id_t'(walk);
        walk_active[walk] = 1'b1;
      end
      default: begin
        e3[slot].tlb.fault = 1'b1;
        e3[slot].tlb.cause = cause;
        e3[slot].uop.agu_fault = (outcome == 3);
      end
    endcase
  endfunction

  // Choose hit, miss or fault for a store part in E3
  function automatic void random_outcome(int slot);
    if (chance(p_fault)) begin
      if (chance(20)) set_translation(slot, 3, 0, CauseStorePage);
      else set_translation(slot, 2, 0, chance(50) ? CauseStorePage : CauseStoreAccess);
      return;
    end
    if (chance(p_miss)) begin
      set_translation(slot, 1, $urandom_range(3, 0), '0);
      return;
    end
    set_translation(slot, 0, 0, '0);
  endfunction

  function automatic void put_load(int slot, va_t va, logic [GRANULE_BYTES-1:0] mask, int boundary,
                                   lq_id_t lq_id);
    e3[slot] = '0;
    e3[slot].valid = 1'b1;
    e3[slot].uop.kind = UOP_LOAD;
    e3[slot].uop.size = SIZE_D;
    e3[slot].uop.lq_id = lq_id;
    e3[slot].uop.sq_id = model.id_of(boundary);
    e3[slot].uop.va = va;
    e3[slot].uop.mask = mask;
    e3[slot].tlb.hit = 1'b1;
    e3[slot].tlb.pa = pa_of(va);
    e3[slot].hit = 1'b1;
  endfunction

  // STB1 bytes for a load, mostly from the right store
  function automatic void random_forward(int slot, int boundary);
    logic [PA_W-1:3] granule;
    granule = e3[slot].tlb.pa[PA_W-1:3];
    e3[slot].fwd = '0;
    for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
      int source;
      if (!e3[slot].uop.mask[byte_index]) continue;
      source = model.stb1_source(granule, byte_index, boundary);
      if (model.is_sc(source)) source = -1;
      if (source >= 0 && chance(90)) begin
        e3[slot].fwd.stb1[byte_index]  = 1'b1;
        e3[slot].fwd.sq_id[byte_index] = model.id_of(source);
        if (chance(8)) e3[slot].fwd.sq_id[byte_index] = model.id_of(source - 1);
      end else if (chance(6)) begin
        e3[slot].fwd.stb1[byte_index]  = 1'b1;
        e3[slot].fwd.sq_id[byte_index] = model.id_of($urandom_range(tail_seq + 2, commit_seq));
      end
    end
  endfunction

  // Random stimulus

  function automatic int committable();
    int count;
    count = 0;
    for (int seq = commit_seq; seq < tail_seq && count < COMMIT_STORES; seq++) begin
      if (!stores.exists(seq) || !stores[seq].completed || stores[seq].exception) break;
      if (stores[seq].complete_cycle >= now) break;
      if (stores[seq].sc && (!stores[seq].sc_decided || stores[seq].sc_decide_cycle >= now)) break;
      count++;
    end
    return count;
  endfunction

  function automatic void random_group();
    group = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (slot > 0 && !group.slot[slot-1].valid) break;
      group.slot[slot].valid = chance(85);
      if (chance(p_store)) begin
        group.slot[slot].op = chance(95) ? MEM_STORE : MEM_SC;
      end else begin
        case ($urandom_range(
            9, 0
        ))
          6: group.slot[slot].op = MEM_LR;
          7: group.slot[slot].op = MEM_AMO;
          8: group.slot[slot].op = MEM_FENCE;
          9: group.slot[slot].op = MEM_FENCE_TSO;
          default: group.slot[slot].op = MEM_LOAD;
        endcase
      end
      group.slot[slot].size = mem_size_e'($urandom_range(3, 0));
      if (group.slot[slot].op == MEM_SC) group.slot[slot].size = chance(50) ? SIZE_W : SIZE_D;
      group.slot[slot].rob_id = rob_id_t'($urandom());
      group.slot[slot].pc = {$urandom(), $urandom()};
      if (group.slot[slot].op == MEM_STORE || group.slot[slot].op == MEM_SC) begin
        group.slot[slot].rob_id = free_rob_id();
      end
    end
    group_pending = group.slot[0].valid;
  endfunction

  function automatic void random_inputs();
    bit slot_used[SLICES];
    int commit_count;
    int flush_seq;
    int seqs[$];

    for (int slot = 0; slot < SLICES; slot++) slot_used[slot] = 1'b0;

    // Move the LQ window on now and then, never in a flush cycle
    if (chance(20)) lq_cursor++;

    // Readiness of the banks and the drain
    drain_ready = chance(p_drain_ready);
    // The write buffers take every store on their credit, often with one entry left
    for (int bank = 0; bank < SLICES; bank++) begin
      if (chance(p_wb_ready)) begin
        wb_credit[bank] = chance(50) ? WbCreditW'(1) : WbCreditW'($urandom_range(2, WbEntries));
      end
      replay_ready[bank] = chance(p_replay_ready);
    end

    // Decide the SC at the commit point once every older store has left
    if (stores.exists(commit_seq) && model.head_seq == commit_seq) begin
      tb_store next;
      next = stores[commit_seq];
      if (next.sc && !next.sc_decided && next.completed && next.complete_cycle < now &&
          !next.exception && chance(
              p_sc_decide
          )) begin
        decide_sc(commit_seq, chance(60));
      end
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
            stores[commit_seq+commit_count].exception && chance(
            40
        )) begin
      flush_seq = commit_seq + commit_count;
    end else if (chance(p_flush)) begin
      int oldest;
      oldest = commit_seq + commit_count;
      if (stores.exists(oldest) && stores[oldest].sc_decided) oldest++;
      if (oldest <= tail_seq) flush_seq = $urandom_range(tail_seq, oldest);
    end
    if (flush_seq >= 0) begin
      flush_valid = 1'b1;
      flush.sq_id = model.id_of(flush_seq);
      flush.lq_id = flush_lq_id();
    end

    // Offer a group, never in a flush cycle
    if (!group_pending && chance(p_dispatch)) random_group();
    if (group_pending && !flush_valid) begin
      dispatch_offer = 1'b1;
      dispatch = group;
    end

    // Return granted replays to E3
    foreach (returns[index]) begin
      if (returns[index].due == now) begin
        int bank;
        bank = returns[index].bank;
        slot_used[bank] = 1'b1;
        e3[bank] = '0;
        e3[bank].valid = 1'b1;
        e3[bank].uop = returns[index].uop;
        random_outcome(bank);
      end
    end

    // Execute stores that have not run yet, nfs stores on any slice
    foreach (stores[seq]) if (!stores[seq].committed) seqs.push_back(seq);
    seqs.shuffle();
    foreach (seqs[index]) begin
      tb_store store;
      store = stores[seqs[index]];
      for (int part = 0; part < store.parts; part++) begin
        int slot;
        slot = store.nfs ? $urandom_range(SLICES - 1, 0) : bank_of_va(store.va[part]);
        if (!store.issued[part] && !slot_used[slot] && (now >= store.dispatch_cycle + 2) && chance(
                p_execute
            )) begin
          slot_used[slot] = 1'b1;
          store.issued[part] = 1'b1;
          put_store(slot, store, part, 0, 0, '0);
          random_outcome(slot);
        end
      end
    end

    // Fill the other slots with loads
    for (int attempt = 0; attempt < SLICES; attempt++) begin
      va_t va;
      logic [GRANULE_BYTES-1:0] mask;
      int slot;
      int boundary;
      if (!chance(p_load)) continue;
      va   = random_va();
      mask = random_mask();
      if (chance(p_near)) near_address(va, mask);
      if (chance(10)) va[13:12] = 2'($urandom_range(3, 0));
      slot = bank_of_va(va);
      if (slot_used[slot]) continue;
      slot_used[slot] = 1'b1;
      boundary = $urandom_range(settled_seq, commit_seq + commit_count);
      put_load(slot, va, mask, boundary, random_lq_id());
      e3[slot].hit = chance(70);
      e3[slot].uop.split = chance(8);
      e3[slot].uop.skip_stb1 = chance(25);
      if (!e3[slot].uop.skip_stb1 && chance(p_forward)) random_forward(slot, boundary);
      if (chance(6)) begin
        e3[slot].tlb.hit  = 1'b0;
        e3[slot].tlb.miss = 1'b1;
      end else if (chance(4)) begin
        e3[slot].tlb.hit   = 1'b0;
        e3[slot].tlb.fault = 1'b1;
        e3[slot].tlb.cause = CauseLoadPage;
      end else if (chance(2)) begin
        e3[slot].uop.kind = UOP_RETURN;
      end
    end

    // End one walk
    if (chance(p_walk_done)) begin
      int walks[$];
      for (int walk = 0; walk < 4; walk++) if (walk_active[walk]) walks.push_back(walk);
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

    if (chance(p_ssbd_toggle)) ssbd = !ssbd;

    // Hold replays for a while, as a bank fence does
    if (hold_left == 0 && chance(p_hold)) hold_left = $urandom_range(24, 1);
    if (hold_left > 0) begin
      replay_hold = 1'b1;
      hold_left--;
    end

    // Change the bank map after the last cycle of a hold, as the clear cycle
    // of a fence does, and only while no replay is offered
    if (SwitchMap && hold_was_on && !replay_hold && replay_valid == '0 && chance(50)) begin
      bank_map = (bank_map == MAP_FULL) ? MAP_FENCED : MAP_FULL;
    end
  endfunction

  // Pick a load address that meets a store in flight or one that has just left
  function automatic void near_address(inout va_t va, inout logic [GRANULE_BYTES-1:0] mask);
    int keys[$];
    tb_store store;
    int part;
    foreach (stores[seq]) keys.push_back(seq);
    if (keys.size() == 0) return;
    keys.shuffle();
    store = stores[keys[0]];
    part = $urandom_range(store.parts - 1, 0);
    va = {store.va[part][XLEN-1:3], 3'($urandom_range(7, 0))};
    if (chance(70)) mask = store.mask[part] | random_mask();
  endfunction

  // Monitor: follow the transfers that the stimulus reacts to

  function automatic void observe();
    // Replays granted now come back two cycles later
    for (int bank = 0; bank < SLICES; bank++) begin
      if (replay_valid[bank] && replay_ready[bank]) begin
        returns.push_back('{due: now + 2, bank: bank, uop: replay_uop[bank]});
      end
    end

    // Forget the replays placed in E3 in this cycle
    begin
      tb_return_t waiting[$];
      foreach (returns[index]) if (returns[index].due > now) waiting.push_back(returns[index]);
      returns = waiting;
    end

    // Walks that end are free again
    if (walk_done_valid) walk_active[walk_done_id] = 1'b0;

    // Completions seen by the core
    for (int slot = 0; slot < SLICES; slot++) begin
      if (complete[slot].valid) begin
        foreach (stores[seq]) begin
          if (stores[seq].rob_id == complete[slot].rob_id && !stores[seq].completed) begin
            stores[seq].completed = 1'b1;
            stores[seq].complete_cycle = now;
            stores[seq].exception = complete[slot].exception;
          end
        end
      end
    end

    // SC outcomes given to STB2
    if (sc_done_valid) begin
      int seq;
      seq = find_seq(sc_done_sq_id);
      stores[seq].sc_decided = 1'b1;
      stores[seq].sc_decide_cycle = now;
    end

    // Commits
    for (int count = 0; count < int'(commit_stores); count++) begin
      stores[commit_seq].committed = 1'b1;
      commit_seq++;
    end

    // Drop what the flush removes
    if (flush_valid) begin
      int flush_seq;
      tb_return_t kept[$];
      flush_seq = find_seq(flush.sq_id);
      foreach (returns[index]) begin
        if (find_seq(returns[index].uop.sq_id) < flush_seq) kept.push_back(returns[index]);
      end
      returns = kept;
      for (int seq = flush_seq; seq < tail_seq; seq++) stores.delete(seq);
      tail_seq = flush_seq;
    end

    // Create the stores of a group that was taken
    if (dispatch_valid && dispatch_ready) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (dispatch.slot[slot].valid &&
            (dispatch.slot[slot].op == MEM_STORE || dispatch.slot[slot].op == MEM_SC)) begin
          tb_store store;
          store = new(tail_seq);
          store.dispatch_cycle = now;
          store.rob_id = dispatch.slot[slot].rob_id;
          store.size = dispatch.slot[slot].size;
          store.lq_id = random_lq_id();
          store.nfs = chance(30);
          store.sc = dispatch.slot[slot].op == MEM_SC;
          if (store.sc) begin
            store.nfs = 1'b1;
            shape_store(store, random_va() & ~va_t'((1 << int'(store.size)) - 1));
          end else begin
            shape_store(store, random_va());
          end
          stores[tail_seq] = store;
          tail_seq++;
        end
      end
      group_pending = 1'b0;
    end

    // Forget the stores that have left
    foreach (stores[seq]) begin
      if (seq < model.head_seq) stores.delete(seq);
    end
  endfunction

  function automatic stb2_ports_t sample ();
    stb2_ports_t p;
    p.rst_n = rst_n;
    p.dispatch_offer = dispatch_offer;
    p.dispatch_valid = dispatch_valid;
    p.dispatch = dispatch;
    p.dispatch_ready = dispatch_ready;
    p.dispatch_sq_id = dispatch_sq_id;
    p.e3 = e3;
    p.ssbd = ssbd;
    p.release_valid = release_valid;
    p.release_data = release_data;
    p.check_rsp_valid = check_rsp_valid;
    p.check_rsp = check_rsp;
    p.complete = complete;
    p.replay_valid = replay_valid;
    p.replay_uop = replay_uop;
    p.replay_ready = replay_ready;
    p.walk_done_valid = walk_done_valid;
    p.walk_done_id = walk_done_id;
    p.walk_done_fault = walk_done_fault;
    p.walk_done_access = walk_done_access;
    p.commit_stores = commit_stores;
    p.drain_valid = drain_valid;
    p.drain = drain;
    p.drain_ready = drain_ready;
    p.wb_valid = wb_valid;
    p.wb = wb;
    p.wb_ready = wb_ready;
    for (int bank = 0; bank < SLICES; bank++) p.wb_credit[bank] = int'(wb_credit[bank]);
    p.visible_sq_id = visible_sq_id;
    p.empty = empty;
    p.flush_valid = flush_valid;
    p.flush = flush;
    p.sc_done_valid = sc_done_valid;
    p.sc_done_sq_id = sc_done_sq_id;
    p.sc_done_success = sc_done_success;
    p.replay_hold = replay_hold;
    p.bank_map = bank_map;
    return p;
  endfunction

  // Cycle engine

  // The stimulus drives the inputs right after the falling edge, and the
  // monitor runs the model one time step later, before the rising edge.
  bit monitor_on;

  always @(negedge clk_i) begin
    if (monitor_on) begin
      #1;
      model.step(sample (), now);
      if (rst_n) observe();
    end
  end

  bit reset_done;

  task automatic begin_cycle();
    @(negedge clk_i);
    now++;
    settled_seq   = (last_tail_seq < tail_seq) ? last_tail_seq : tail_seq;
    last_tail_seq = tail_seq;
    hold_was_on   = replay_hold;
    idle_inputs();
    if (reset_done) begin
      rst_n = 1'b1;
      reset_done = 1'b0;
    end
  endtask

  task automatic end_cycle();
    #2;
  endtask

  // Give every bank the credit of an empty write buffer
  function automatic void open_write_buffers();
    for (int bank = 0; bank < SLICES; bank++) wb_credit[bank] = WbCreditW'(WbEntries);
  endfunction

  task automatic idle_cycles(int count);
    for (int cycle = 0; cycle < count; cycle++) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  task automatic random_cycles(int count, bit until_empty = 1'b0);
    for (int cycle = 0; cycle < count; cycle++) begin
      if (until_empty && model.held() == 0 && !group_pending) break;
      begin_cycle();
      random_inputs();
      end_cycle();
    end
  endtask

  // Hold reset for some cycles; the next cycle runs out of reset
  task automatic apply_reset(int cycles);
    stimulus_reset();
    for (int cycle = 0; cycle < cycles; cycle++) begin
      begin_cycle();
      rst_n = 1'b0;
      drain_ready = 1'b1;
      wb_ready = '1;
      open_write_buffers();
      replay_ready = '1;
      end_cycle();
    end
    reset_done = 1'b1;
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
    p_forward = 60;
    p_ssbd_toggle = 2;
    p_sc_decide = 40;
    p_hold = 2;
  endfunction

  // Give STB2 the outcome of the SC at the commit point
  function automatic void decide_sc(int seq, bit success);
    sc_done_valid   = 1'b1;
    sc_done_sq_id   = model.id_of(seq);
    sc_done_success = success;
  endfunction

  `include "tb_stb2_directed.svh"

  // Test sequence

  initial begin
    int unsigned seed;
    done_o = 1'b0;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    now = 0;
    n_resets = 0;
    bank_map = BankMap;
    hold_was_on = 1'b0;
    reset_done = 1'b0;
    rob_counter = 0;
    lq_cursor = 1000;
    hold_left = 0;
    idle_inputs();
    ssbd  = 1'b0;
    model = new(Name, Cfg, Banks);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 7919 + SeedOffset));
    $display("%s: %0d entries, %0d banks, seed %0d", Name, Depth, Banks, seed);
    monitor_on = 1'b1;
    apply_reset(4);

    directed();

    set_knobs(50, 40, 60, 80, 10, 3, 1);
    random_cycles(RandomCycles);
    $display("%s: balanced phase done at cycle %0d", Name, now);

    // Fill the queue behind a stalled write-out
    set_knobs(90, 40, 20, 5, 5, 1, 0);
    random_cycles(RandomCycles / 4);
    $display("%s: fill phase done at cycle %0d", Name, now);

    // Run with many misses, faults and flushes
    set_knobs(50, 50, 60, 70, 40, 10, 6);
    random_cycles(RandomCycles / 2);
    $display("%s: miss phase done at cycle %0d", Name, now);

    // Reset in the middle of traffic and start again at once
    apply_reset(3);
    set_knobs(70, 50, 70, 90, 10, 3, 2);
    random_cycles(RandomCycles / 2);
    $display("%s: restart phase done at cycle %0d", Name, now);

    // Drain everything that is left
    set_knobs(0, 80, 100, 100, 5, 0, 0);
    p_walk_done   = 60;
    p_walk_fault  = 0;
    p_hold        = 0;
    hold_left     = 0;
    group_pending = 1'b0;
    random_cycles(5000, 1'b1);
    idle_cycles(4);
    model.report();
    if (model.held() != 0 || !empty) model.mismatch("drain", "stores left after the drain phase");

    // Every rule must have been reached
    if (model.n_fail == 0 || model.n_wait == 0 || model.n_window_wait == 0 ||
        model.n_stb1_pass == 0 || model.n_skip_wait == 0 || model.n_ssbd_wait == 0 ||
        model.n_ssbd_unknown_wait == 0 || model.n_replays == 0 || model.n_flushes == 0 ||
        model.n_killed_checks == 0 || model.n_fault_completions == 0 ||
        model.n_walk_completions == 0 || model.n_wraps < 2 || model.n_refused_groups == 0 ||
        model.n_dual_left == 0 || model.n_variant_loads == 0 || model.n_sc_left_success == 0 ||
        model.n_sc_left_fail == 0 || model.n_sc_alone == 0 || model.n_hold_cycles == 0 ||
        n_resets < 2 || (SwitchMap && model.n_map_switches == 0)) begin
      $fatal(1, "%s: a rule was not reached by the stimulus", Name);
    end
    monitor_on = 1'b0;
    done_o = 1'b1;
  end

endmodule
