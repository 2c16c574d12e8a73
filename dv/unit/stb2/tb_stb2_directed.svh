// STB2 directed cases

// Offer a group of the given operations until STB2 takes it
task automatic d_dispatch(mem_op_e ops[$], mem_size_e sizes[$], output int first_seq);
  group = '0;
  foreach (ops[slot]) begin
    group.slot[slot].valid = 1'b1;
    group.slot[slot].op = ops[slot];
    group.slot[slot].size = sizes[slot];
    group.slot[slot].rob_id = (ops[slot] == MEM_STORE || ops[slot] == MEM_SC) ?
        free_rob_id() : rob_id_t'($urandom());
  end
  group_pending = 1'b1;
  first_seq = tail_seq;
  while (group_pending) begin
    begin_cycle();
    dispatch_offer = 1'b1;
    dispatch = group;
    end_cycle();
  end

  // STB2 writes the entries in the next cycle
  idle_cycles(1);
endtask

function automatic void d_shape(int seq, va_t va, mem_size_e size);
  stores[seq].size = size;
  shape_store(stores[seq], va);
endfunction

// Translate the first part of each store in one cycle, each on the slice of its bank
task automatic d_execute(int seqs[$]);
  begin_cycle();
  foreach (seqs[index]) begin
    tb_store store;
    store = stores[seqs[index]];
    store.issued[0] = 1'b1;
    put_store(bank_of_va(store.va[0]), store, 0, 0, 0, '0);
  end
  end_cycle();
endtask

task automatic d_wait_completed(int seq);
  int cycles;
  cycles = 0;
  while (!stores[seq].completed) begin
    idle_cycles(1);
    cycles++;
    if (cycles > 20) $fatal(1, "%s: directed store %0d does not complete", Name, seq);
  end
endtask

// Commit the oldest stores, which must have completed
task automatic d_commit(int count);
  while (count > 0) begin
    int step;
    step = (count > COMMIT_STORES) ? COMMIT_STORES : count;
    begin_cycle();
    if (committable() < step) $fatal(1, "%s: directed commit of stores not completed", Name);
    commit_stores = COMMIT_STORES'(step);
    end_cycle();
    count -= step;
  end
endtask

// Open the drain and the write buffers until the given store has left
task automatic d_leave(int seq, output int left_cycle);
  int cycles;
  cycles = 0;
  while (model.head_seq <= seq) begin
    begin_cycle();
    drain_ready = 1'b1;
    wb_ready = '1;
    open_write_buffers();
    end_cycle();
    cycles++;
    if (cycles > 20) $fatal(1, "%s: directed store %0d does not leave", Name, seq);
  end
  left_cycle = now;
endtask

task automatic d_load(va_t va, logic [GRANULE_BYTES-1:0] mask, int boundary, bit skip,
                      csl_fwd_t fwd, output int slot);
  begin_cycle();
  slot = bank_of_va(va);
  put_load(slot, va, mask, boundary, random_lq_id());
  e3[slot].uop.skip_stb1 = skip;
  e3[slot].fwd = fwd;
  end_cycle();
endtask

// The model must see the case as intended, and the scoreboard then holds the unit to it
task automatic d_expect(string what, int slot, bit release_data, bit pass, bit wait_store,
                        int wait_seq);
  d_expect_now(what, slot, release_data, pass, wait_store, wait_seq);
  idle_cycles(3);
endtask

task automatic d_expect_now(string what, int slot, bit release_data, bit pass, bit wait_store,
                            int wait_seq);
  load_check_t check;
  bit found;
  found = 1'b0;
  foreach (model.checks[index]) begin
    if (model.checks[index].e3_cycle == now && model.checks[index].slot == slot) begin
      check = model.checks[index];
      found = 1'b1;
    end
  end
  if (!found) $fatal(1, "%s: directed %s: the model saw no load check", Name, what);
  if (check.verdict[0].release_data != release_data || check.verdict[0].pass != pass ||
      check.verdict[0].wait_store != wait_store ||
      (wait_store && check.verdict[0].wait_sq_id != model.id_of(
          wait_seq
      ))) begin
    $fatal(1, "%s: directed %s: the model gives %s", Name, what, model.verdict_text(
           check.verdict[0]));
  end
  $display("%s: directed %s: %s", Name, what, model.verdict_text(check.verdict[0]));
endtask

function automatic csl_fwd_t fwd_bytes(logic [GRANULE_BYTES-1:0] bytes, int seq);
  csl_fwd_t fwd;
  fwd = '0;
  for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
    if (bytes[byte_index]) begin
      fwd.stb1[byte_index]  = 1'b1;
      fwd.sq_id[byte_index] = model.id_of(seq);
    end
  end
  return fwd;
endfunction

function automatic csl_fwd_t fwd_add(csl_fwd_t fwd, logic [GRANULE_BYTES-1:0] bytes, int seq);
  for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
    if (bytes[byte_index]) begin
      fwd.stb1[byte_index]  = 1'b1;
      fwd.sq_id[byte_index] = model.id_of(seq);
    end
  end
  return fwd;
endfunction

// Run the queue empty with every store translating at once
task automatic d_empty_queue();
  set_knobs(0, 100, 100, 100, 0, 0, 0);
  p_load = 0;
  p_ssbd_toggle = 0;
  random_cycles(2000, 1'b1);
  if (model.held() != 0) $fatal(1, "%s: directed queue does not empty", Name);
endtask

// Stores only, so the identifiers advance quickly
task automatic d_advance_to(int target);
  set_knobs(100, 100, 100, 100, 0, 0, 0);
  p_store = 100;
  p_load = 0;
  p_ssbd_toggle = 0;
  while (tail_seq < target - 8) random_cycles(1);
  d_empty_queue();
  while (tail_seq < target) begin
    int seq;
    if (model.free_entries() < 4) d_empty_queue();
    d_dispatch('{MEM_STORE}, '{SIZE_B}, seq);
  end
  d_empty_queue();
endtask

// A load built from two older stores and cache bytes
task automatic d_two_stores_and_cache();
  va_t base;
  int first;
  int second;
  int slot;
  int left_cycle;
  csl_fwd_t fwd;

  base = 64'h0000_0010_0000_0100;
  d_dispatch('{MEM_STORE, MEM_STORE, MEM_LOAD, MEM_STORE}, '{SIZE_B, SIZE_B, SIZE_D, SIZE_D},
             first);
  second = first + 1;
  d_shape(first, base + 1, SIZE_B);
  d_shape(second, base + 5, SIZE_B);
  d_shape(first + 2, base + 64'h40, SIZE_D);
  d_execute('{first});
  d_execute('{second, first + 2});
  d_wait_completed(second);

  fwd = fwd_add(fwd_bytes(8'h02, first), 8'h20, second);
  d_load(base, 8'hFF, first + 2, 1'b0, fwd, slot);
  d_expect("two stores from STB1 and cache bytes", slot, 1'b1, 1'b1, 1'b0, 0);
  d_load(base, 8'hFF, first + 2, 1'b0, fwd_bytes(8'h02, first), slot);
  d_expect("one store from STB1, the other from the cache", slot, 1'b1, 1'b0, 1'b0, 0);
  d_load(base, 8'hFF, first + 2, 1'b0, fwd_add(fwd_bytes(8'h02, second), 8'h20, second), slot);
  d_expect("a byte from the wrong store", slot, 1'b1, 1'b0, 1'b0, 0);
  d_load(base, 8'hFF, first + 2, 1'b0, '0, slot);
  d_expect("both stores missed in STB1", slot, 1'b0, 1'b0, 1'b0, 0);
  d_load(base, 8'hFF, first + 2, 1'b1, '0, slot);
  d_expect("skip_stb1 waits on the younger store", slot, 1'b0, 1'b0, 1'b1, second);
  d_load(base, 8'h0F, first + 2, 1'b1, '0, slot);
  d_expect("skip_stb1 waits on the only covering store", slot, 1'b0, 1'b0, 1'b1, first);
  d_load(base, 8'hFF, second, 1'b1, '0, slot);
  d_expect("the younger store is not older than the load", slot, 1'b0, 1'b0, 1'b1, first);

  // Let both leave, then load inside and after the window
  d_commit(2);
  d_leave(second, left_cycle);
  d_load(base, 8'hFF, first + 2, 1'b1, '0, slot);
  d_expect("skip_stb1 against the written-store window", slot, 1'b0, 1'b0, 1'b1, second);
  d_load(base, 8'hFF, first + 2, 1'b1, '0, slot);
  d_expect("skip_stb1 after the window", slot, 1'b1, 1'b1, 1'b0, 0);
  d_empty_queue();
endtask

// STB1 lost the store that a load needs
task automatic d_stb1_overwritten();
  va_t base;
  int first;
  int slot;
  int left_cycle;
  csl_fwd_t fwd;

  base = 64'h0000_0010_0000_0180;
  d_dispatch('{MEM_STORE, MEM_STORE, MEM_LOAD, MEM_STORE}, '{SIZE_W, SIZE_W, SIZE_W, SIZE_W},
             first);
  d_shape(first, base, SIZE_W);
  d_shape(first + 1, base, SIZE_W);
  d_shape(first + 2, base, SIZE_W);
  d_execute('{first});
  d_execute('{first + 1});
  d_execute('{first + 2});
  d_wait_completed(first + 2);

  d_load(base, 8'h0F, first + 2, 1'b0, fwd_bytes(8'h0F, first), slot);
  d_expect("STB1 still holds the older store", slot, 1'b1, 1'b0, 1'b0, 0);
  d_load(base, 8'h0F, first + 2, 1'b0, '0, slot);
  d_expect("the needed store was replaced in STB1", slot, 1'b0, 1'b0, 1'b0, 0);
  d_load(base, 8'h0F, first + 2, 1'b0, fwd_bytes(8'h0F, first + 2), slot);
  d_expect("STB1 gives a younger store", slot, 1'b1, 1'b0, 1'b0, 0);
  d_load(base, 8'h0F, first + 2, 1'b0, fwd_bytes(8'h0F, first + 1), slot);
  d_expect("STB1 gives the needed store", slot, 1'b1, 1'b1, 1'b0, 0);
  d_load(base, 8'h0F, first + 2, 1'b1, '0, slot);
  d_expect("the retry with skip_stb1 waits", slot, 1'b0, 1'b0, 1'b1, first + 1);

  d_commit(2);
  d_leave(first + 1, left_cycle);

  // Let the write-out stage hand the store to its write buffer, and the
  // check window of stores taken in the previous cycle pass it
  repeat (2) begin
    begin_cycle();
    wb_ready = '1;
    open_write_buffers();
    end_cycle();
  end
  d_load(base, 8'h0F, first + 2, 1'b1, '0, slot);
  d_expect("the retry after the store left", slot, 1'b1, 1'b1, 1'b0, 0);
  d_empty_queue();
endtask

// Identifiers wrap inside a group, and flushes cross the wrap both ways
task automatic d_flush_wrap();
  va_t base;
  int  first;
  int  wrap_seq;
  int  again;
  int  slot;

  base = 64'h0000_0010_0000_0200;
  wrap_seq = ((tail_seq + 10 + Depth - 1) / Depth) * Depth;
  d_advance_to(wrap_seq - 2);
  d_dispatch('{MEM_STORE, MEM_STORE, MEM_STORE, MEM_STORE}, '{SIZE_B, SIZE_B, SIZE_B, SIZE_B},
             first);
  if (first != wrap_seq - 2) $fatal(1, "%s: directed wrap starts at %0d", Name, first);
  for (int seq = first; seq < first + 4; seq++) d_shape(seq, base, SIZE_B);
  d_execute('{first});
  d_execute('{first + 1});
  d_execute('{first + 2});
  d_execute('{first + 3});
  d_wait_completed(first + 3);

  d_load(base, 8'h01, first + 3, 1'b1, '0, slot);
  d_expect("a load after the wrap waits on the store at index 0", slot, 1'b0, 1'b0, 1'b1,
           first + 2);
  d_load(base, 8'h01, first + 2, 1'b1, '0, slot);
  d_expect("a load at the wrap waits on the last index", slot, 1'b0, 1'b0, 1'b1, first + 1);

  // Flush back across the wrap and dispatch again
  begin_cycle();
  flush_valid = 1'b1;
  flush.sq_id = model.id_of(first + 1);
  flush.lq_id = flush_lq_id();
  end_cycle();
  d_dispatch('{MEM_LOAD, MEM_STORE, MEM_STORE}, '{SIZE_D, SIZE_B, SIZE_B}, again);
  if (again != first + 1) $fatal(1, "%s: directed flush did not roll the tail back", Name);
  d_shape(again, base + 64'h40, SIZE_B);
  d_shape(again + 1, base, SIZE_B);
  d_load(base, 8'h01, first + 3, 1'b1, '0, slot);
  d_expect("after the flush only the store before it is older", slot, 1'b0, 1'b0, 1'b1, first);

  // Flush to the first id after the wrap
  d_execute('{again});
  d_execute('{again + 1});
  d_wait_completed(again + 1);
  begin_cycle();
  flush_valid = 1'b1;
  flush.sq_id = model.id_of(wrap_seq);
  flush.lq_id = flush_lq_id();
  end_cycle();
  d_dispatch('{MEM_STORE}, '{SIZE_B}, again);
  if (again != wrap_seq) $fatal(1, "%s: directed second flush did not roll back", Name);
  d_load(base, 8'h01, wrap_seq + 1, 1'b1, '0, slot);
  d_expect("after the second flush only the oldest store covers the byte", slot, 1'b0, 1'b0, 1'b1,
           first);
  d_empty_queue();
  $display("%s: directed flush across the wrap at %0d passed", Name, wrap_seq);
endtask

// Two stores on both sides of the SQ id wrap end their walks with a fault in
// consecutive cycles, and a flush from the younger one comes in the cycle in
// which its completion is picked. The older store at the last index lies
// before the flush point although its index is higher, so it must complete,
// and the younger one must never complete.
task automatic d_flush_pending_pick();
  va_t base;
  int wrap_seq;
  int first;
  int flush_cycle;
  rob_id_t removed_rob;

  base = 64'h0000_0010_0000_0300;
  wrap_seq = ((tail_seq + 10 + Depth - 1) / Depth) * Depth;
  d_advance_to(wrap_seq - 1);
  d_dispatch('{MEM_STORE, MEM_STORE}, '{SIZE_B, SIZE_B}, first);
  if (first != wrap_seq - 1) $fatal(1, "%s: directed pending pick starts at %0d", Name, first);
  d_shape(first, base, SIZE_B);
  d_shape(first + 1, base + 64'h40, SIZE_B);
  if (bank_of_va(stores[first].va[0]) == bank_of_va(stores[first+1].va[0])) begin
    $fatal(1, "%s: directed pending pick needs two banks", Name);
  end

  // Miss in the DTLB on two walks in one cycle
  begin_cycle();
  for (int seq = first; seq < first + 2; seq++) begin
    stores[seq].issued[0] = 1'b1;
    put_store(bank_of_va(stores[seq].va[0]), stores[seq], 0, 1, seq - first, '0);
  end
  end_cycle();
  idle_cycles(1);

  // End both walks with a page fault, one cycle apart
  for (int walk = 0; walk < 2; walk++) begin
    begin_cycle();
    walk_done_valid = 1'b1;
    walk_done_id = walk_id_t'(walk);
    walk_done_fault = 1'b1;
    end_cycle();
  end

  // Flush from the younger store while its completion is picked
  removed_rob = stores[first+1].rob_id;
  begin_cycle();
  flush_valid = 1'b1;
  flush.sq_id = model.id_of(first + 1);
  flush.lq_id = flush_lq_id();
  end_cycle();
  flush_cycle = now;

  // Watch the completion slots for a while
  while (now < flush_cycle + 12) begin
    begin_cycle();
    for (int slot = 0; slot < SLICES; slot++) begin
      if (complete[slot].valid && complete[slot].rob_id == removed_rob) begin
        $fatal(1, "%s: directed pending pick: the flushed store completes in cycle %0d", Name, now);
      end
    end
    end_cycle();
  end
  if (!stores[first].completed || !stores[first].exception) begin
    $fatal(1, "%s: directed pending pick: the older store has not completed with its fault", Name);
  end
  d_empty_queue();
  $display("%s: directed flush of a picked completion across the wrap at %0d passed", Name,
           wrap_seq);
endtask

// A group that does not fit is refused whole and taken once room is made
task automatic d_full_refuses_group();
  int seq;
  int waited;
  d_empty_queue();
  while (model.free_entries() > 3) begin
    if (model.free_entries() >= 7) begin
      d_dispatch('{MEM_STORE, MEM_STORE, MEM_STORE, MEM_STORE}, '{SIZE_D, SIZE_D, SIZE_D, SIZE_D},
                 seq);
    end else begin
      d_dispatch('{MEM_STORE}, '{SIZE_D}, seq);
    end
  end

  // Offer four stores against three free entries
  group = '0;
  for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
    group.slot[slot].valid = 1'b1;
    group.slot[slot].op = (slot == 3) ? MEM_SC : MEM_STORE;
    group.slot[slot].size = SIZE_D;
    group.slot[slot].rob_id = free_rob_id();
  end
  group_pending = 1'b1;
  seq = tail_seq;
  for (int cycle = 0; cycle < 8; cycle++) begin
    begin_cycle();
    dispatch_offer = 1'b1;
    dispatch = group;
    end_cycle();
  end
  if (!group_pending || model.free_entries() != 3) begin
    $fatal(1, "%s: directed group of four stores was not held", Name);
  end

  // Let the oldest store leave and keep offering the group
  waited = 0;
  set_knobs(0, 100, 100, 100, 0, 0, 0);
  p_load = 0;
  p_ssbd_toggle = 0;
  while (group_pending) begin
    begin_cycle();
    random_inputs();
    dispatch_offer = 1'b1;
    dispatch = group;
    end_cycle();
    if (model.free_entries() >= 4) waited++;
    if (waited > 1) $fatal(1, "%s: directed group not taken with room for it", Name);
  end
  if (seq != tail_seq - 4) $fatal(1, "%s: directed group took %0d entries", Name, tail_seq - seq);
  d_empty_queue();
  $display("%s: directed full queue held a group of four stores", Name);
endtask

// SSBD holds a load behind an older store without an address
task automatic d_ssbd_hold();
  va_t base;
  int  first;
  int  slot;

  base = 64'h0000_0010_0000_0300;
  begin_cycle();
  ssbd = 1'b1;
  end_cycle();
  d_dispatch('{MEM_STORE, MEM_LOAD, MEM_STORE, MEM_LOAD}, '{SIZE_D, SIZE_D, SIZE_B, SIZE_D}, first);
  d_shape(first, base + 64'h80, SIZE_D);
  d_shape(first + 1, base, SIZE_B);
  d_execute('{first + 1});
  d_wait_completed(first + 1);

  d_load(base + 64'h10, 8'hFF, first + 2, 1'b0, '0, slot);
  d_expect("SSBD holds a load behind a store without an address", slot, 1'b0, 1'b0, 1'b1, first);
  d_load(base, 8'hFF, first + 2, 1'b0, '0, slot);
  d_expect("SSBD leaves a cache byte behind a store to fail", slot, 1'b0, 1'b0, 1'b0, 0);
  d_load(base, 8'h01, first + 2, 1'b0, fwd_bytes(8'h01, first + 1), slot);
  d_expect("SSBD waits on the covering store that STB1 gave", slot, 1'b0, 1'b0, 1'b1, first + 1);
  d_load(base, 8'hFF, first + 1, 1'b1, '0, slot);
  d_expect("SSBD holds a skip_stb1 load behind the unknown store", slot, 1'b0, 1'b0, 1'b1, first);
  d_load(base + 64'h10, 8'hFF, first, 1'b0, '0, slot);
  d_expect("SSBD releases a load with no older store", slot, 1'b1, 1'b1, 1'b0, 0);

  // Give the older store its address
  d_execute('{first});
  d_wait_completed(first);
  d_load(base + 64'h10, 8'hFF, first + 2, 1'b0, '0, slot);
  d_expect("SSBD releases once every older store has its address", slot, 1'b1, 1'b1, 1'b0, 0);
  d_load(base, 8'h01, first + 2, 1'b0, fwd_bytes(8'h01, first + 1), slot);
  d_expect("SSBD never releases STB1 bytes", slot, 1'b0, 1'b0, 1'b1, first + 1);
  begin_cycle();
  ssbd = 1'b0;
  end_cycle();
  d_load(base, 8'h01, first + 2, 1'b0, fwd_bytes(8'h01, first + 1), slot);
  d_expect("without SSBD the same STB1 byte passes", slot, 1'b1, 1'b1, 1'b0, 0);
  d_empty_queue();
endtask

// A store with PA bit 55 set in the written-store window, against loads with and without it
task automatic d_high_pa_window();
  localparam pa_t HighPa = pa_t'(1) << (PA_W - 1);
  va_t base;
  va_t other;
  int  first;
  int  slot;
  int  other_slot;
  int  left_cycle;

  base  = 64'h0000_0010_0000_0500;
  other = base + 64'h40;
  d_dispatch('{MEM_STORE, MEM_LOAD}, '{SIZE_W, SIZE_D}, first);
  d_shape(first, base, SIZE_W);
  begin_cycle();
  slot = bank_of_va(base);
  stores[first].issued[0] = 1'b1;
  put_store(slot, stores[first], 0, 0, 0, '0);
  e3[slot].tlb.pa = pa_of(base) | HighPa;
  end_cycle();
  d_wait_completed(first);
  d_commit(1);
  d_leave(first, left_cycle);

  // Both loads meet the window in the cycle after the store left
  begin_cycle();
  other_slot = bank_of_va(other);
  put_load(slot, base, 8'h0F, first + 1, random_lq_id());
  e3[slot].uop.skip_stb1 = 1'b1;
  e3[slot].tlb.pa = pa_of(base) | HighPa;
  put_load(other_slot, other, 8'h0F, first + 1, random_lq_id());
  e3[other_slot].uop.skip_stb1 = 1'b1;
  e3[other_slot].tlb.pa = pa_of(base) & ~HighPa;
  end_cycle();
  d_expect_now("window store with PA bit 55 set", slot, 1'b0, 1'b0, 1'b1, first);
  d_expect_now("window store against a PA without bit 55", other_slot, 1'b1, 1'b1, 1'b0, 0);
  idle_cycles(3);
  d_empty_queue();
endtask

task automatic d_decide(int seq, bit success);
  begin_cycle();
  if (model.head_seq != seq || commit_seq != seq) begin
    $fatal(1, "%s: directed SC %0d is not at the head", Name, seq);
  end
  decide_sc(seq, success);
  end_cycle();
endtask

// An SC waits out loads of its bytes, and leaves STB2 alone once committed
task automatic d_sc_alone();
  va_t base;
  int  first;
  int  slot;
  int  left_cycle;

  base = 64'h0000_0010_0000_0600;
  d_empty_queue();
  d_dispatch('{MEM_SC, MEM_STORE, MEM_SC, MEM_STORE}, '{SIZE_W, SIZE_W, SIZE_D, SIZE_B}, first);
  d_shape(first, base, SIZE_W);
  d_shape(first + 1, base + 64'h40, SIZE_W);
  d_shape(first + 2, base + 64'h08, SIZE_D);
  d_shape(first + 3, base + 64'h48, SIZE_B);
  d_execute('{first, first + 1});
  d_execute('{first + 2, first + 3});
  d_wait_completed(first + 3);

  d_load(base, 8'h0F, first + 1, 1'b1, '0, slot);
  d_expect("skip_stb1 load waits on an SC", slot, 1'b0, 1'b0, 1'b1, first);
  d_load(base, 8'h0F, first + 1, 1'b0, '0, slot);
  d_expect("a load of SC bytes from the cache fails", slot, 1'b0, 1'b0, 1'b0, 0);

  // Succeed the first SC and commit it with the store behind it
  d_decide(first, 1'b1);
  d_commit(2);
  d_leave(first + 1, left_cycle);
  if (model.stores[first].part[0].left_cycle >= model.stores[first+1].part[0].left_cycle) begin
    $fatal(1, "%s: directed successful SC did not leave alone", Name);
  end

  // Fail the second SC, which reaches neither the drain nor the write buffer
  d_decide(first + 2, 1'b0);
  d_commit(2);
  d_leave(first + 3, left_cycle);
  if (model.stores[first+2].part[0].left_cycle >= model.stores[first+3].part[0].left_cycle) begin
    $fatal(1, "%s: directed failed SC did not leave alone", Name);
  end
  idle_cycles(2);
  d_load(base + 64'h08, 8'hFF, first + 4, 1'b1, '0, slot);
  d_expect("a failed SC that has left holds no load", slot, 1'b1, 1'b1, 1'b0, 0);
  d_empty_queue();
  $display("%s: directed SC cases passed", Name);
endtask

task automatic directed();
  d_two_stores_and_cache();
  d_high_pa_window();
  d_stb1_overwritten();
  d_flush_wrap();
  d_flush_pending_pick();
  d_full_refuses_group();
  d_ssbd_hold();
  d_sc_alone();
  $display("%s: directed cases passed", Name);
endtask
