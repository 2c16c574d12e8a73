// Predictor unit testbench

module csl_pred_tb;
  import csl_pkg::*;
  import csl_pred_model_pkg::*;

  localparam csl_cfg_t CfgA = CslCfgA;
  localparam csl_cfg_t CfgB = CslCfgB;
  localparam int unsigned LqEntries = CfgA.lq_entries;
  localparam int unsigned SqEntries = CfgA.stb2_entries;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned Sites = 24;

  // A µop in flight, in in_flight order
  typedef struct {
    mem_op_e     op;
    lq_id_t      lq_id;
    sq_id_t      sq_id;
    logic [63:0] pc;
    logic [63:0] va;
    bit          executed;
  } uop_t;

  // A static memory instruction of the random in_flight
  typedef struct {
    mem_op_e     op;
    logic [63:0] pc;
    logic [63:0] base;
    int unsigned stride;
    int unsigned count;
  } site_t;

  logic clk;
  logic rst_n;
  cycle_in_t in;
  csl_predict_t predict_a;
  csl_predict_t predict_b;

  pred_model model_a;
  pred_model model_b;
  csl_bank_map_e bank_map;

  uop_t in_flight[$];
  sq_id_t committed_stores[$];
  lq_id_t lq_tail;
  sq_id_t sq_tail;
  site_t site[Sites];

  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;
  int unsigned seen_bank[4];
  int unsigned seen_nfs;
  int unsigned seen_wait;
  int unsigned seen_group_wait;
  int unsigned seen_flush_train;
  int unsigned seen_flush;
  int unsigned seen_violation;
  int unsigned seen_needed;
  int unsigned seen_stale;
  int unsigned retired_loads;
  int unsigned retired_stores;

  csl_pred #(
      .Cfg(CfgA)
  ) u_pred_a (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dispatch_fire_i  (in.fire),
      .dispatch_i       (in.dispatch),
      .dispatch_rsp_i   (in.ids),
      .predict_o        (predict_a),
      .e3_i             (in.e3),
      .check_rsp_valid_i(in.check_valid),
      .check_rsp_i      (in.check),
      .order_valid_i    (in.order_valid),
      .order_lq_id_i    (in.order_lq_id),
      .order_sq_id_i    (in.order_sq_id),
      .commit_loads_i   (3'(in.commit_loads)),
      .commit_stores_i  (2'(in.commit_stores)),
      .flush_valid_i    (in.flush),
      .flush_sq_id_i    (in.flush_sq_id),
      .bank_map_i       (bank_map)
  );

  csl_pred #(
      .Cfg(CfgB)
  ) u_pred_b (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dispatch_fire_i  (in.fire),
      .dispatch_i       (in.dispatch),
      .dispatch_rsp_i   (in.ids),
      .predict_o        (predict_b),
      .e3_i             (in.e3),
      .check_rsp_valid_i(in.check_valid),
      .check_rsp_i      (in.check),
      .order_valid_i    (in.order_valid),
      .order_lq_id_i    (in.order_lq_id),
      .order_sq_id_i    (in.order_sq_id),
      .commit_loads_i   (3'(in.commit_loads)),
      .commit_stores_i  (2'(in.commit_stores)),
      .flush_valid_i    (in.flush),
      .flush_sq_id_i    (in.flush_sq_id),
      .bank_map_i       (bank_map)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Identifier helpers
  function automatic lq_id_t next_lq(lq_id_t id);
    return lq_inc(id, LqEntries);
  endfunction

  function automatic sq_id_t next_sq(sq_id_t id);
    return sq_inc(id, SqEntries);
  endfunction

  function automatic bit is_lq_op(mem_op_e op);
    return op inside {MEM_LOAD, MEM_LR, MEM_AMO};
  endfunction

  function automatic bit is_sq_op(mem_op_e op);
    return op inside {MEM_STORE, MEM_SC};
  endfunction

  function automatic int unsigned lq_used();
    int unsigned used = 0;
    foreach (in_flight[i]) used += is_lq_op(in_flight[i].op);
    return used;
  endfunction

  function automatic int unsigned sq_used();
    int unsigned used = 0;
    foreach (in_flight[i]) used += is_sq_op(in_flight[i].op);
    return used;
  endfunction

  function automatic cycle_in_t idle();
    cycle_in_t value;
    value.fire = 1'b0;
    value.dispatch = '0;
    value.ids = '0;
    value.e3 = '0;
    value.check_valid = '0;
    value.check = '0;
    value.order_valid = '0;
    value.order_lq_id = '0;
    value.order_sq_id = '0;
    value.commit_loads = 0;
    value.commit_stores = 0;
    value.flush = 1'b0;
    value.flush_sq_id = '0;
    return value;
  endfunction

  // Checks that fail today, each with its reason; they are reported and do not fail the run
  string       known_failure[string];

  int unsigned failed       [string];
  int unsigned passed       [string];
  bit          fenced_phase;

  function automatic void note_check(string name, bit ok, string detail);
    if (ok) begin
      passed[name]++;
      return;
    end
    failed[name]++;
    if (failed[name] <= 5) begin
      $display("%s cycle %0d [%s] %s", known_failure.exists(name) ? "KNOWN" : "ERROR", cycle, name,
               detail);
    end
  endfunction

  function automatic bit is_legal_wait(pred_model model, int k, sq_id_t id);
    foreach (model.legal_wait[k][n]) if (model.legal_wait[k][n] == int'(id)) return 1;
    return 0;
  endfunction

  // Compare one unit with its model, field by field, and check what holds whatever the tables
  function automatic void check_variant(string name, csl_predict_t seen, pred_model model,
                                        bit variant_b);
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      csl_predict_slot_t got;
      csl_predict_slot_t want;
      string where;
      got   = seen.slot[k];
      want  = model.expected.slot[k];
      where = $sformatf("%s slot %0d: seen %p, model %p", name, k, got, want);

      // Shape of the slot
      note_check("slot_shape",
                 got.valid === want.valid &&
                 (got.valid || got == '0) && !(got.nfs && got.wait_valid) &&
                 (got.wait_valid || got.wait_sq_id == '0),
                 where);
      if (!got.valid || !want.valid) continue;
      if (variant_b) note_check("pair_bank", got.bank inside {2'd0, 2'd2}, where);
      if (fenced_phase && !variant_b)
        note_check("fenced_bank", got.bank inside {2'd0, 2'd1}, where);

      // Exact fields
      if (fenced_phase && !variant_b)
        note_check("bank_low_bit", got.bank[0] === want.bank[0], where);
      else if (!fenced_phase) note_check("bank", got.bank === want.bank, where);
      note_check("nfs", got.nfs === want.nfs, where);
      note_check("wait",
                 got.wait_valid === want.wait_valid &&
                 (!want.wait_valid || got.wait_sq_id === want.wait_sq_id),
                 where);
      if (got.wait_valid) note_check("wait_target", is_legal_wait(model, k, got.wait_sq_id), where);
    end
  endfunction

  task automatic check_outputs(string where);
    check_variant({"A ", where}, predict_a, model_a, 1'b0);
    check_variant({"B ", where}, predict_b, model_b, 1'b1);
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (predict_a.slot[k].valid) seen_bank[predict_a.slot[k].bank]++;
      if (predict_a.slot[k].nfs) seen_nfs++;
      if (predict_a.slot[k].wait_valid) seen_wait++;
    end
  endtask

  // Fold the named checks into the error count
  task automatic report_checks();
    foreach (passed[name]) begin
      int unsigned misses;
      misses = failed.exists(name) ? failed[name] : 0;
      $display("check %-14s %0d passed, %0d failed", name, passed[name], misses);
    end
    foreach (failed[name]) begin
      if (!passed.exists(name)) $display("check %-14s 0 passed, %0d failed", name, failed[name]);
      if (known_failure.exists(name)) $display("known failure %s: %s", name, known_failure[name]);
      else errors += failed[name];
    end
    foreach (known_failure[name]) begin
      if (!failed.exists(name)) begin
        errors++;
        $display("ERROR: known failure %s now passes, take it off the list", name);
      end
    end
  endtask

  // Drive one cycle and step the models at its clock edge
  task automatic run_cycle(cycle_in_t value);
    in = value;
    if (value.flush && (value.commit_loads + value.commit_stores != 0)) seen_flush_train++;
    if (value.flush) seen_flush++;
    seen_violation += $countones(value.order_valid);
    retired_loads += value.commit_loads;
    retired_stores += value.commit_stores;
    @(posedge clk);
    if (rst_n) begin
      model_a.step(value);
      model_b.step(value);
    end
    @(negedge clk);
    cycle++;
    check_outputs("run");
  endtask

  task automatic reset_unit(int unsigned cycles);
    in = idle();
    @(negedge clk);
    rst_n = 1'b0;
    model_a.reset();
    model_b.reset();
    in_flight.delete();
    committed_stores.delete();
    lq_tail = '0;
    sq_tail = '0;
    repeat (cycles) begin
      @(negedge clk);
      if (predict_a !== '0 || predict_b !== '0) begin
        errors++;
        $display("ERROR cycle %0d: predict_o not zero in reset", cycle);
      end
    end
    rst_n = 1'b1;
  endtask

  // Add a group to the cycle and to the in_flight
  function automatic void add_group(ref cycle_in_t value, input mem_op_e op[$],
                                    input logic [63:0] pc[$], input logic [63:0] va[$]);
    value.fire = 1'b1;
    for (int k = 0; k < op.size(); k++) begin
      uop_t uop;
      value.dispatch.slot[k].valid = 1'b1;
      value.dispatch.slot[k].op = op[k];
      value.dispatch.slot[k].size = SIZE_D;
      value.dispatch.slot[k].pc = pc[k];
      value.dispatch.slot[k].rob_id = rob_id_t'(cycle + k);
      value.ids.slot[k].lq_id = lq_tail;
      value.ids.slot[k].sq_id = sq_tail;
      uop.op = op[k];
      uop.lq_id = lq_tail;
      uop.sq_id = sq_tail;
      uop.pc = pc[k];
      uop.va = va[k];
      uop.executed = 1'b0;
      in_flight.push_back(uop);
      if (is_lq_op(op[k])) lq_tail = next_lq(lq_tail);
      if (is_sq_op(op[k])) sq_tail = next_sq(sq_tail);
    end
  endfunction

  // Put a µop of the in_flight into E3 on a slice
  function automatic void add_e3(ref cycle_in_t value, input int unsigned slice, input uop_t uop,
                                 input bit part);
    value.e3[slice].valid = 1'b1;
    value.e3[slice].uop.kind = is_sq_op(uop.op) ? UOP_STORE : UOP_LOAD;
    value.e3[slice].uop.lq_id = uop.lq_id;
    value.e3[slice].uop.sq_id = uop.sq_id;
    value.e3[slice].uop.va = part ? {uop.va[63:3] + 61'd1, 3'd0} : uop.va;
    value.e3[slice].uop.part = part;
    value.e3[slice].uop.mask = 8'hff;
    value.e3[slice].tlb.hit = 1'b1;
    foreach (in_flight[i]) begin
      if (!part && in_flight[i].op == uop.op && in_flight[i].lq_id == uop.lq_id &&
          in_flight[i].sq_id == uop.sq_id)
        in_flight[i].executed = 1'b1;
    end
  endfunction

  // Retire the oldest µops
  function automatic void add_commit(ref cycle_in_t value, input int unsigned loads,
                                     input int unsigned stores);
    while (in_flight.size() != 0) begin
      if (is_lq_op(in_flight[0].op)) begin
        if (value.commit_loads == loads) break;
        value.commit_loads++;
      end else if (is_sq_op(in_flight[0].op)) begin
        // A store completes, so commits, only after its first part has executed
        if (value.commit_stores == stores || !in_flight[0].executed) break;
        value.commit_stores++;
        committed_stores.push_back(in_flight[0].sq_id);
        if (committed_stores.size() > 8) void'(committed_stores.pop_front());
      end
      void'(in_flight.pop_front());
    end
  endfunction

  // Remove the µops from position first on
  function automatic void add_flush(ref cycle_in_t value, input int unsigned first);
    value.flush = 1'b1;
    if (first < in_flight.size()) begin
      lq_tail = in_flight[first].lq_id;
      sq_tail = in_flight[first].sq_id;
    end
    value.flush_sq_id = sq_tail;
    while (in_flight.size() > first) void'(in_flight.pop_back());
  endfunction

  function automatic int find_uop(lq_id_t lq_id, sq_id_t sq_id, mem_op_e op);
    foreach (in_flight[i]) begin
      if (in_flight[i].op == op && in_flight[i].lq_id == lq_id && in_flight[i].sq_id == sq_id)
        return i;
    end
    return -1;
  endfunction

  // Run one µop alone through dispatch, E3 and commit
  task automatic lone_uop(mem_op_e op, logic [63:0] pc, logic [63:0] va, bit forwarded);
    cycle_in_t value;
    uop_t uop;

    value = idle();
    add_group(value, '{op}, '{pc}, '{va});
    uop = in_flight[in_flight.size()-1];
    run_cycle(value);

    value = idle();
    add_e3(value, 0, uop, 1'b0);
    run_cycle(value);

    // Let a younger load take a byte from the store
    if (forwarded) begin
      cycle_in_t fwd;
      fwd = idle();
      fwd.e3[1].valid = 1'b1;
      fwd.e3[1].uop.kind = UOP_LOAD;
      fwd.e3[1].uop.lq_id = lq_tail;
      fwd.e3[1].fwd.stb1[2] = 1'b1;
      fwd.e3[1].fwd.sq_id[2] = uop.sq_id;
      run_cycle(fwd);
    end

    value = idle();
    add_commit(value, 4, 2);
    run_cycle(value);
    run_cycle(idle());
  endtask

  // Dispatch a group and return the predictions seen for it
  task automatic predict_group(mem_op_e op[$], logic [63:0] pc[$], logic [63:0] va[$],
                               output csl_predict_t seen_a, output csl_predict_t seen_b);
    cycle_in_t value;
    value = idle();
    add_group(value, op, pc, va);
    run_cycle(value);
    seen_a = predict_a;
    seen_b = predict_b;
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end else begin
      $display("  ok: %s", what);
    end
  endtask

  // Retire everything in flight
  task automatic drain_program();
    while (in_flight.size() != 0) begin
      cycle_in_t value;
      value = idle();
      add_commit(value, 4, 2);
      if (in_flight.size() != 0 && is_sq_op(in_flight[0].op) && !in_flight[0].executed)
        add_e3(value, 0, in_flight[0], 1'b0);
      run_cycle(value);
    end
    run_cycle(idle());
    run_cycle(idle());
  endtask

  task automatic directed_bank();
    csl_predict_t seen_a;
    csl_predict_t seen_b;
    logic [63:0] pc;
    pc = 64'h0000_0000_8000_1234;
    $display("directed: bank learning");
    predict_group('{MEM_LOAD}, '{pc}, '{64'h10c0}, seen_a, seen_b);
    expect_true(seen_a.slot[0].valid && seen_a.slot[0].bank == 2'd0,
                "untrained load predicts bank 0");
    drain_program();
    repeat (40) lone_uop(MEM_LOAD, pc, 64'h20c0, 1'b0);
    predict_group('{MEM_LOAD}, '{pc}, '{64'h20c0}, seen_a, seen_b);
    expect_true(seen_a.slot[0].bank == 2'd3, "trained load predicts bank 3 in variant A");
    expect_true(seen_b.slot[0].bank == 2'd2, "trained load predicts pair 1 (bank 2) in variant B");
    drain_program();
    repeat (40) lone_uop(MEM_STORE, pc + 64'h40, 64'h2040, 1'b0);
    predict_group('{MEM_STORE}, '{pc + 64'h40}, '{64'h2040}, seen_a, seen_b);
    expect_true(seen_a.slot[0].bank == 2'd1, "trained store predicts bank 1 in variant A");
    drain_program();
  endtask

  task automatic directed_nfs();
    csl_predict_t seen_a;
    csl_predict_t seen_b;
    logic [63:0] pc;
    pc = 64'h0000_0000_8000_5678;
    $display("directed: non-forwarding store");
    repeat (6) lone_uop(MEM_STORE, pc, 64'h3000, 1'b0);
    predict_group('{MEM_STORE}, '{pc}, '{64'h3000}, seen_a, seen_b);
    expect_true(!seen_a.slot[0].nfs, "six quiet commits do not predict nfs");
    drain_program();
    lone_uop(MEM_STORE, pc, 64'h3000, 1'b0);
    predict_group('{MEM_STORE, MEM_LOAD}, '{pc, pc}, '{64'h3000, 64'h3000}, seen_a, seen_b);
    expect_true(seen_a.slot[0].nfs && !seen_a.slot[1].nfs, "the seventh predicts nfs, loads never");
    drain_program();
    lone_uop(MEM_STORE, pc, 64'h3000, 1'b1);
    predict_group('{MEM_STORE}, '{pc}, '{64'h3000}, seen_a, seen_b);
    expect_true(!seen_a.slot[0].nfs, "a forwarding commit clears nfs");
    seen_needed++;
    drain_program();
  endtask

  task automatic directed_store_set();
    csl_predict_t seen_a;
    csl_predict_t seen_b;
    logic [63:0] store_pc;
    logic [63:0] load_pc;
    cycle_in_t value;
    uop_t store;
    uop_t load;
    sq_id_t group_store;
    store_pc = 64'h0000_0000_8000_9000;
    load_pc  = 64'h0000_0000_8000_9010;
    $display("directed: store set");

    // Violate and redispatch the load
    value = idle();
    add_group(value, '{MEM_STORE, MEM_LOAD}, '{store_pc, load_pc}, '{64'h4000, 64'h4000});
    store = in_flight[in_flight.size()-2];
    load  = in_flight[in_flight.size()-1];
    run_cycle(value);
    value = idle();
    add_e3(value, 2, load, 1'b0);
    run_cycle(value);
    value = idle();
    add_e3(value, 0, store, 1'b0);
    run_cycle(value);
    value = idle();
    value.order_valid[3] = 1'b1;
    value.order_lq_id[3] = load.lq_id;
    value.order_sq_id[3] = store.sq_id;
    run_cycle(value);
    value = idle();
    add_flush(value, in_flight.size() - 1);
    run_cycle(value);
    predict_group('{MEM_LOAD}, '{load_pc}, '{64'h4000}, seen_a, seen_b);
    expect_true(!seen_a.slot[0].wait_valid, "no wait before the store commits");
    drain_program();

    // Wait inside a group and across groups
    value = idle();
    add_group(value, '{MEM_STORE, MEM_FENCE, MEM_LOAD}, '{store_pc, 64'h0, load_pc},
              '{64'h4000, 64'h0, 64'h4000});
    group_store = value.ids.slot[0].sq_id;
    run_cycle(value);
    seen_a = predict_a;
    expect_true(seen_a.slot[2].wait_valid && seen_a.slot[2].wait_sq_id == group_store,
                "load waits for the store of an older slot");
    expect_true(!seen_a.slot[1].valid && !seen_a.slot[0].wait_valid, "fence and store get no wait");
    seen_group_wait++;
    predict_group('{MEM_LOAD}, '{load_pc}, '{64'h4000}, seen_a, seen_b);
    expect_true(seen_a.slot[0].wait_valid && seen_a.slot[0].wait_sq_id == group_store,
                "load waits for the last fetched store");
    expect_true(seen_b.slot[0].wait_valid && seen_b.slot[0].wait_sq_id == group_store,
                "variant B waits the same way");

    // Flush the store away
    value = idle();
    add_flush(value, find_uop(in_flight[0].lq_id, group_store, MEM_STORE));
    run_cycle(value);
    predict_group('{MEM_LOAD}, '{load_pc}, '{64'h4000}, seen_a, seen_b);
    expect_true(!seen_a.slot[0].wait_valid, "no wait after the store is flushed");
    drain_program();

    // Commit the store away
    predict_group('{MEM_STORE}, '{store_pc}, '{64'h4000}, seen_a, seen_b);
    value = idle();
    add_e3(value, 0, in_flight[in_flight.size()-1], 1'b0);
    run_cycle(value);
    value = idle();
    add_commit(value, 4, 2);
    run_cycle(value);
    predict_group('{MEM_LOAD}, '{load_pc}, '{64'h4000}, seen_a, seen_b);
    expect_true(!seen_a.slot[0].wait_valid, "no wait after the store commits");
    drain_program();
  endtask

  task automatic directed_flush_training();
    csl_predict_t seen_a;
    csl_predict_t seen_b;
    logic [63:0] flushed_pc;
    logic [63:0] kept_pc;
    cycle_in_t value;
    uop_t flushed;
    uop_t kept;
    flushed_pc = 64'h0000_0000_8000_a000;
    kept_pc = 64'h0000_0000_8000_a100;
    $display("directed: flush during training");

    // A store marked as forwarding is flushed and its id given to another store
    value = idle();
    add_group(value, '{MEM_STORE, MEM_LOAD}, '{kept_pc + 64'h8, kept_pc + 64'h10},
              '{64'h5000, 64'h5008});
    run_cycle(value);
    value = idle();
    add_group(value, '{MEM_STORE}, '{flushed_pc}, '{64'h5000});
    flushed = in_flight[in_flight.size()-1];
    run_cycle(value);
    value = idle();
    add_e3(value, 0, in_flight[0], 1'b0);
    add_e3(value, 1, in_flight[1], 1'b0);
    add_e3(value, 2, flushed, 1'b0);
    value.check_valid[3] = 1'b1;
    value.check[3].wait_store = 1'b1;
    value.check[3].wait_sq_id = flushed.sq_id;
    run_cycle(value);

    // Commit the older µops while flushing the younger store, then flush again
    value = idle();
    add_commit(value, 1, 1);
    add_flush(value, 0);
    run_cycle(value);
    value = idle();
    add_group(value, '{MEM_STORE}, '{kept_pc}, '{64'h5000});
    kept = in_flight[in_flight.size()-1];
    run_cycle(value);
    expect_true(kept.sq_id == flushed.sq_id, "the new store reuses the flushed SQ id");
    value = idle();
    add_e3(value, 0, kept, 1'b0);
    run_cycle(value);
    value = idle();
    add_commit(value, 4, 2);
    run_cycle(value);
    value = idle();
    add_flush(value, 0);
    run_cycle(value);
    run_cycle(idle());

    // Six more quiet commits saturate the counter only if the flushed mark was dropped
    repeat (6) lone_uop(MEM_STORE, kept_pc, 64'h5000, 1'b0);
    predict_group('{MEM_STORE}, '{kept_pc}, '{64'h5000}, seen_a, seen_b);
    expect_true(seen_a.slot[0].nfs, "a flushed store's forwarding mark never trains");
    drain_program();
  endtask

  // Random in_flight sites
  task automatic make_sites();
    for (int s = 0; s < Sites; s++) begin
      int unsigned kind;
      kind = $urandom_range(0, 9);
      site[s].op = (kind < 4) ? MEM_LOAD : (kind < 9) ? MEM_STORE :
          (kind == 9 && s % 2 == 0) ? MEM_LR : MEM_FENCE;
      site[s].pc = {32'h0, 4'h8, 16'h0, 12'($urandom_range(0, 4095))} & ~64'h9;
      site[s].pc[3] = s[1];
      site[s].base = 64'(($urandom_range(0, 255)) << 6);
      site[s].stride = (s % 3 == 0) ? 0 : (s % 3 == 1) ? 8 : 64;
      site[s].count = 0;
    end
  endtask

  // Stores of PCs with bit 3 set forward to loads in the random program
  function automatic bit forwards(uop_t uop);
    return uop.pc[3];
  endfunction

  function automatic int unsigned pick_in_flight(bit want_store, int unsigned first,
                                                 output bit found, input int want_forward = -1);
    int unsigned candidates[$];
    for (int i = first; i < in_flight.size(); i++) begin
      if ((want_store ? is_sq_op(
              in_flight[i].op
          ) : is_lq_op(
              in_flight[i].op
          )) && (want_forward < 0 || forwards(
              in_flight[i]
          ) == want_forward[0])) begin
        candidates.push_back(i);
      end
    end
    found = candidates.size() != 0;
    if (!found) return 0;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task automatic random_cycle(int unsigned flush_percent);
    cycle_in_t value;
    int unsigned first;
    bit found;
    value = idle();

    // Retire from the front
    if ($urandom_range(0, 99) < 55) begin
      add_commit(value, $urandom_range(0, 4), $urandom_range(0, 2));
    end
    first = 0;

    // Execute µops of the in_flight on the slices
    for (int b = 0; b < SLICES; b++) begin
      if ($urandom_range(0, 99) < 45) begin
        int unsigned index;
        index = pick_in_flight($urandom_range(0, 1), first, found);
        if (found) begin
          add_e3(value, b, in_flight[index], $urandom_range(0, 9) == 0);
          if (!is_sq_op(in_flight[index].op) && $urandom_range(0, 2) == 0) begin
            int unsigned store;
            sq_id_t source;
            bit stale;
            stale  = $urandom_range(0, 1);
            store  = pick_in_flight(1'b1, 0, found, stale ? 0 : 1);
            source = in_flight[store].sq_id ^ {stale, {SQ_IDX_W{1'b0}}};
            if (found && stale) seen_stale++;
            for (int y = 0; y < GRANULE_BYTES; y++) begin
              if (found && $urandom_range(0, 2) == 0) begin
                value.e3[b].fwd.stb1[y]  = 1'b1;
                value.e3[b].fwd.sq_id[y] = source;
              end
            end
          end
        end
      end
      if ($urandom_range(0, 99) < 15) begin
        int unsigned store;
        bit stale;
        stale = $urandom_range(0, 1);
        store = pick_in_flight(1'b1, 0, found, stale ? 0 : 1);
        value.check_valid[b] = 1'b1;
        value.check[b].pass = $urandom_range(0, 1);
        value.check[b].wait_store = !value.check[b].pass && found;
        if (committed_stores.size() != 0 && $urandom_range(0, 3) == 0) begin
          value.check[b].wait_sq_id =
              committed_stores[$urandom_range(0, committed_stores.size()-1)];
        end else begin
          value.check[b].wait_sq_id = in_flight[store].sq_id ^ {stale, {SQ_IDX_W{1'b0}}};
        end
      end
      if ($urandom_range(0, 99) < 4) begin
        int unsigned store;
        int unsigned load;
        bit found_load;
        store = pick_in_flight(1'b1, 0, found);
        load  = pick_in_flight(1'b0, 0, found_load);
        if (found && found_load) begin
          value.order_valid[b] = 1'b1;
          value.order_sq_id[b] = in_flight[store].sq_id ^
              {$urandom_range(0, 3) == 0, {SQ_IDX_W{1'b0}}};
          value.order_lq_id[b] = in_flight[load].lq_id;
        end
      end
    end

    // Flush, or dispatch a group
    if ($urandom_range(0, 99) < flush_percent) begin
      add_flush(value, $urandom_range(0, in_flight.size()));
    end else if ($urandom_range(0, 99) < 60) begin
      mem_op_e op[$];
      logic [63:0] pc[$];
      logic [63:0] va[$];
      int unsigned size;
      int unsigned loads;
      int unsigned stores;
      size   = $urandom_range(1, 4);
      loads  = 0;
      stores = 0;
      for (int k = 0; k < size; k++) begin
        int unsigned s;
        s = $urandom_range(0, Sites - 1);
        op.push_back(site[s].op);
        pc.push_back(site[s].pc);
        va.push_back(
            site[s].base + 64'(site[s].stride * site[s].count) +
                     ((site[s].stride == 0 && $urandom_range(
            0, 7) == 0) ? 64'h40 : 64'h0));
        site[s].count++;
        loads += is_lq_op(site[s].op);
        stores += is_sq_op(site[s].op);
      end
      if (lq_used() + loads <= LqEntries && sq_used() + stores <= SqEntries) begin
        add_group(value, op, pc, va);
      end
    end
    run_cycle(value);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("csl_pred unit test, seed %0d", seed);
    model_a = new(1'b0, LqEntries, SqEntries, CfgA.bank_pred_entries, CfgA.nfs_entries,
                  CfgA.store_set_entries);
    model_b = new(1'b1, LqEntries, SqEntries, CfgB.bank_pred_entries, CfgB.nfs_entries,
                  CfgB.store_set_entries);
    bank_map = MAP_FULL;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    in = idle();
    reset_unit(3);

    directed_bank();
    directed_nfs();
    directed_store_set();
    directed_flush_training();
    $display("directed tests done at cycle %0d, %0d errors", cycle, errors);

    // Random traffic, with a reset in the middle
    make_sites();
    for (int n = 0; n < RandomCycles; n++) begin
      if (n == RandomCycles / 2) begin
        $display("random: reset in mid-traffic at cycle %0d", cycle);
        reset_unit(2);
      end
      random_cycle((n % 2000 < 1000) ? 2 : 8);
      if (n % 5000 == 4999) begin
        $display("random: %0d cycles, %0d loads and %0d stores retired, %0d errors", n + 1,
                 retired_loads, retired_stores, errors);
      end
    end

    // Stress flush during training
    for (int n = 0; n < 2000; n++) begin
      cycle_in_t value;
      random_cycle(0);
      if (in_flight.size() > 8 && $urandom_range(0, 9) == 0) begin
        value = idle();
        add_commit(value, 4, 2);
        add_flush(value, $urandom_range(0, in_flight.size()));
        run_cycle(value);
        value = idle();
        add_flush(value, $urandom_range(0, in_flight.size()));
        run_cycle(value);
      end
    end
    drain_program();

    // Random traffic under the two-bank map, where only the bank range and bit 0 are checked
    $display("random: two-bank map from cycle %0d", cycle);
    reset_unit(2);
    bank_map = MAP_FENCED;
    fenced_phase = 1'b1;
    for (int n = 0; n < 4000; n++) random_cycle(2);
    drain_program();
    fenced_phase = 1'b0;
    bank_map = MAP_FULL;

    report_checks();
    $display("predictions: bank 0/1/2/3 %0d/%0d/%0d/%0d, nfs %0d, waits %0d", seen_bank[0],
             seen_bank[1], seen_bank[2], seen_bank[3], seen_nfs, seen_wait);
    $display("evidence: %0d loads named a store with a stale wrap bit", seen_stale);
    $display("events: %0d flushes, %0d with retire, %0d violations, %0d loads, %0d stores retired",
             seen_flush, seen_flush_train, seen_violation, retired_loads, retired_stores);
    if (seen_bank[1] == 0 || seen_bank[2] == 0 || seen_bank[3] == 0 || seen_nfs == 0 ||
        seen_wait == 0 || seen_group_wait == 0 || seen_flush_train == 0 || seen_needed == 0 ||
        seen_violation == 0) begin
      errors++;
      $display("ERROR: a prediction kind or event was never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
