// Second-level store buffer

module csl_stb2
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    localparam int unsigned WbCountW = $clog2(Cfg.wb_entries + 1),
    localparam int unsigned SqDepth = Cfg.stb2_entries
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    output logic                               dispatch_ready_o,
    output sq_id_t        [DISPATCH_WIDTH-1:0] dispatch_sq_id_o,

    // Slices in E3 and the load checks
    input  csl_e3_t            [SLICES-1:0] e3_i,
    input  logic                            ssbd_i,
    output logic               [SLICES-1:0] release_valid_o,
    output logic               [SLICES-1:0] release_o,
    output logic               [SLICES-1:0] check_rsp_valid_o,
    output csl_check_rsp_t     [SLICES-1:0] check_rsp_o,
    output csl_complete_slot_t [SLICES-1:0] complete_o,

    // Replays of stores that missed the DTLB
    output logic     [SLICES-1:0] replay_valid_o,
    output csl_uop_t [SLICES-1:0] replay_uop_o,
    input  logic     [SLICES-1:0] replay_ready_i,
    input  logic                  walk_done_valid_i,
    input  walk_id_t              walk_done_id_i,
    input  logic                  walk_done_fault_i,
    input  logic                  walk_done_access_i,

    // Commit and write-out
    input  logic              [COMMIT_STORES-1:0]               commit_stores_i,
    output logic              [COMMIT_STORES-1:0]               drain_valid_o,
    output csl_store_commit_t [COMMIT_STORES-1:0]               drain_o,
    input  logic                                                drain_ready_i,
    input  logic              [       SLICES-1:0][WbCountW-1:0] wb_credit_i,
    output logic              [       SLICES-1:0]               wb_valid_o,
    output csl_store_commit_t [       SLICES-1:0]               wb_o,
    input  logic              [       SLICES-1:0]               wb_ready_i,
    output sq_id_t                                              visible_sq_id_o,
    output sq_id_t                                              head_sq_id_o,
    output logic              [      SqDepth-1:0]               uncommitted_o,
    output logic              [      SqDepth-1:0]               wrap_o,
    output logic                                                empty_o,

    // Recovery
    input logic       flush_valid_i,
    input csl_flush_t flush_i,

    // Bank map in force, and replays held for a bank fence
    input csl_bank_map_e bank_map_i,
    input logic          replay_hold_i,

    // SC outcome from the atomics unit
    input logic   sc_done_valid_i,
    input sq_id_t sc_done_sq_id_i,
    input logic   sc_done_success_i
);

  localparam int unsigned Depth = Cfg.stb2_entries;
  localparam int unsigned Parts = 2;
  localparam int unsigned Banks = SLICES;
  localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES);
  localparam int unsigned CountW = SQ_ID_W + 1;
  localparam int unsigned WindowSlots = 2 * COMMIT_STORES;

  typedef enum logic [2:0] {
    PART_IDLE   = 3'd0,
    PART_WALK   = 3'd1,
    PART_REPLAY = 3'd2,
    PART_SENT   = 3'd3,
    PART_DONE   = 3'd4
  } part_state_e;

  typedef struct packed {
    pa_t                           pa;
    va_t                           va;
    logic [GRANULE_BYTES-1:0]      mask;
    logic [GRANULE_BYTES-1:0][7:0] data;
  } part_t;

  // Identifier arithmetic
  function automatic sq_id_t sq_add(sq_id_t id, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, id[SQ_IDX_W-1:0]} + {{(SQ_IDX_W - 2) {1'b0}}, count};
    if (sum >= (SQ_IDX_W + 1)'(Depth)) begin
      return {~id[SQ_ID_W-1], SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(Depth))};
    end
    return {id[SQ_ID_W-1], sum[SQ_IDX_W-1:0]};
  endfunction

  function automatic logic [CountW-1:0] sq_distance(sq_id_t from, sq_id_t to);
    logic [CountW-1:0] span;
    span = CountW'(to[SQ_IDX_W-1:0]) - CountW'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) span = span + CountW'(Depth);
    return span;
  endfunction

  // An entry with the reference index but the other wrap bit lies a whole
  // queue before the reference, which sq_older would call younger.
  function automatic logic entry_older(logic wrap, logic [SQ_IDX_W-1:0] index, sq_id_t reference);
    if (wrap == reference[SQ_ID_W-1]) return index < reference[SQ_IDX_W-1:0];
    return index >= reference[SQ_IDX_W-1:0];
  endfunction

  // Pointers
  sq_id_t head_q;
  sq_id_t commit_q;
  sq_id_t tail_q;
  logic head_part_q;
  sq_id_t head_d;
  sq_id_t commit_d;
  logic head_part_d;
  logic [Depth-1:0] head_above_q;
  logic [Depth-1:0] head_above_d;

  // Entry control
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] committed_q;
  logic [Depth-1:0] wrap_q;
  logic [Depth-1:0] split_q;
  logic [Depth-1:0] pending_q;
  logic [Depth-1:0] exc_q;
  logic [Depth-1:0] exc_part_q;
  logic [CAUSE_W-1:0] cause_q[Depth];
  logic [Parts-1:0] resolved_q[Depth];
  logic [Parts-1:0] known_q[Depth];
  part_state_e state_q[Depth][Parts];
  walk_id_t walk_q[Depth][Parts];

  logic [Depth-1:0] valid_d;
  logic [Depth-1:0] committed_d;
  logic [Depth-1:0] wrap_d;
  logic [Depth-1:0] split_d;
  logic [Depth-1:0] pending_d;
  logic [Depth-1:0] exc_d;
  logic [Depth-1:0] exc_part_d;
  logic [CAUSE_W-1:0] cause_d[Depth];
  logic [Parts-1:0] resolved_d[Depth];
  logic [Parts-1:0] known_d[Depth];
  part_state_e state_d[Depth][Parts];
  walk_id_t walk_d[Depth][Parts];

  // Entry payload
  rob_id_t rob_q[Depth];
  mem_size_e size_q[Depth];
  lq_id_t lq_q[Depth];
  logic [Depth-1:0] nfs_q;
  logic [Depth-1:0] skip_q;
  part_t part_q[Depth][Parts];

  // Dispatch

  logic [DISPATCH_WIDTH-1:0] slot_store;

  csl_stb2_tail #(
      .Cfg(Cfg)
  ) u_tail (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_i      (dispatch_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_sq_id_o(dispatch_sq_id_o),
      .slot_store_o    (slot_store),
      .flush_valid_i   (flush_valid_i),
      .flush_sq_id_i   (flush_i.sq_id),
      .head_i          (head_q),
      .commit_next_i   (commit_d),
      .tail_o          (tail_q)
  );

  // Register the stores of the group. Their entries are written in the next
  // cycle, which keeps the entry decode off the dispatch port.
  logic [DISPATCH_WIDTH-1:0] alloc_slot_q;
  sq_id_t [DISPATCH_WIDTH-1:0] alloc_sq_id_q;
  rob_id_t [DISPATCH_WIDTH-1:0] alloc_rob_q;
  mem_size_e [DISPATCH_WIDTH-1:0] alloc_size_q;
  logic [DISPATCH_WIDTH-1:0] alloc_sc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
    end else begin
      alloc_slot_q <= {DISPATCH_WIDTH{dispatch_valid_i && !flush_valid_i}} & slot_store;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_sq_id_q[slot] <= dispatch_sq_id_o[slot];
      alloc_rob_q[slot] <= dispatch_i.slot[slot].rob_id;
      alloc_size_q[slot] <= dispatch_i.slot[slot].size;
      alloc_sc_q[slot] <= dispatch_i.slot[slot].op == MEM_SC;
    end
  end

  // Stores in E3

  logic [Banks-1:0] store_valid;
  logic [Banks-1:0] store_part;
  logic [Banks-1:0] store_fault;
  logic [Banks-1:0] store_miss;
  logic [Banks-1:0] store_woken;
  logic [Banks-1:0] store_resolves;
  logic [Banks-1:0][SQ_IDX_W-1:0] store_index;
  logic [Banks-1:0][CAUSE_W-1:0] store_cause;

  logic walk_fault;
  logic [CAUSE_W-1:0] walk_cause;

  assign walk_fault = walk_done_fault_i || walk_done_access_i;
  assign walk_cause = walk_done_access_i ? CauseStoreAccess : CauseStorePage;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_store
    assign store_valid[bank] = e3_i[bank].valid && (e3_i[bank].uop.kind == UOP_STORE);
    assign store_index[bank] = e3_i[bank].uop.sq_id[SQ_IDX_W-1:0];
    assign store_part[bank] = e3_i[bank].uop.split && e3_i[bank].uop.part;
    assign store_fault[bank] = e3_i[bank].tlb.fault || e3_i[bank].uop.agu_fault;
    assign store_miss[bank] = !store_fault[bank] && e3_i[bank].tlb.miss;
    assign store_woken[bank] = store_miss[bank] && walk_done_valid_i &&
        (walk_done_id_i == e3_i[bank].tlb.walk_id);
    assign store_resolves[bank] = !store_miss[bank] || (store_woken[bank] && walk_fault);
    assign store_cause[bank] = e3_i[bank].tlb.fault ? e3_i[bank].tlb.cause : CauseStorePage;
  end

  // Flush

  logic [Depth-1:0] commit_mark;
  logic [Depth-1:0] flush_beyond;
  logic [Depth-1:0] removed;

  always_comb begin
    commit_mark = '0;
    for (int unsigned step = 0; step < COMMIT_STORES; step++) begin
      logic [SQ_IDX_W-1:0] index;
      index = sq_add(commit_q, 3'(step)) [SQ_IDX_W-1:0];
      if (step < 32'(commit_stores_i)) commit_mark[index] = 1'b1;
    end
  end

  // Compare every entry with the flush point under its own wrap bit
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      flush_beyond[entry] = flush_valid_i &&
          !entry_older(wrap_q[entry], SQ_IDX_W'(entry), flush_i.sq_id);
    end
  end

  // Remove the uncommitted entries from the flush point on
  assign removed = flush_beyond & valid_q & ~committed_q & ~commit_mark;

  // Drop a registered allocation that the flush removes
  logic [DISPATCH_WIDTH-1:0] alloc_take;

  always_comb begin
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_take[slot] = alloc_slot_q[slot] &&
          !(flush_valid_i && !entry_older(alloc_sq_id_q[slot][SQ_ID_W-1],
                                          alloc_sq_id_q[slot][SQ_IDX_W-1:0], flush_i.sq_id));
    end
  end

  // Completion
  logic [Depth-1:0] direct_entry;
  logic pending_take;
  logic [Depth-1:0] pending_pick;
  logic [Banks-1:0] store_split;
  sq_id_t [Banks-1:0] store_sq_id;
  va_t part_va[Depth][Parts];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_store_id
    assign store_split[bank] = e3_i[bank].uop.split;
    assign store_sq_id[bank] = e3_i[bank].uop.sq_id;
  end

  csl_stb2_complete #(
      .Cfg  (Cfg),
      .Parts(Parts)
  ) u_complete (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid),
      .store_resolves_i(store_resolves),
      .store_split_i   (store_split),
      .store_part_i    (store_part),
      .store_sq_id_i   (store_sq_id),
      .valid_i         (valid_q),
      .wrap_i          (wrap_q),
      .pending_i       (pending_q),
      .resolved_i      (resolved_q),
      .head_index_i    (head_q[SQ_IDX_W-1:0]),
      .head_above_i    (head_above_q),
      .flush_beyond_i  (flush_beyond),
      .rob_i           (rob_q),
      .exc_i           (exc_q),
      .exc_part_i      (exc_part_q),
      .cause_i         (cause_q),
      .va_i            (part_va),
      .direct_entry_o  (direct_entry),
      .pending_take_o  (pending_take),
      .pending_pick_o  (pending_pick),
      .flush_valid_i   (flush_valid_i),
      .flush_sq_id_i   (flush_i.sq_id),
      .complete_o      (complete_o)
  );

  // Replay
  logic [Depth*Parts-1:0] replay_due_q;
  logic [Depth*Parts-1:0] replay_due_d;
  logic [Depth*Parts-1:0] replay_sent;
  pa_t part_pa[Depth][Parts];
  logic [GRANULE_BYTES-1:0] part_mask[Depth][Parts];
  logic [GRANULE_BYTES-1:0][7:0] part_data[Depth][Parts];

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        part_pa[entry][part]   = part_q[entry][part].pa;
        part_va[entry][part]   = part_q[entry][part].va;
        part_mask[entry][part] = part_q[entry][part].mask;
        part_data[entry][part] = part_q[entry][part].data;
      end
    end
  end

  // Keep the parts that wait for a replay in flops of their own, so that the
  // replay pick starts from registers and not from the entry state. A part
  // waits from the end of its walk until it is sent or a flush removes its
  // store. Such a store is never committed, so the flush compare alone
  // decides, which keeps the commit count off this path.
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        logic start;
        start = valid_q[entry] && (state_q[entry][part] == PART_WALK) && walk_done_valid_i &&
            (walk_q[entry][part] == walk_done_id_i) && !walk_fault;
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (valid_q[entry] && store_valid[bank] && (store_index[bank] == SQ_IDX_W'(entry)) &&
              (32'(store_part[bank]) == part) && store_woken[bank] && !walk_fault) begin
            start = 1'b1;
          end
        end
        replay_due_d[entry*Parts+part] = (replay_due_q[entry*Parts+part] || start) &&
            !flush_beyond[entry] && !replay_sent[entry*Parts+part];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_due_q <= '0;
    end else begin
      replay_due_q <= replay_due_d;
    end
  end

  csl_stb2_replay #(
      .Cfg  (Cfg),
      .Parts(Parts)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .due_i         (replay_due_q),
      .head_above_i  (head_above_q),
      .removed_i     (removed),
      .wrap_i        (wrap_q),
      .split_i       (split_q),
      .nfs_i         (nfs_q),
      .skip_i        (skip_q),
      .size_i        (size_q),
      .lq_id_i       (lq_q),
      .va_i          (part_va),
      .mask_i        (part_mask),
      .data_i        (part_data),
      .replay_valid_o(replay_valid_o),
      .replay_uop_o  (replay_uop_o),
      .replay_ready_i(replay_ready_i),
      .sent_o        (replay_sent),
      .bank_map_i    (bank_map_i),
      .hold_i        (replay_hold_i)
  );

  // Write-out of committed stores

  logic [COMMIT_STORES-1:0][SQ_IDX_W-1:0] out_index;
  logic [COMMIT_STORES-1:0] out_part;
  logic [COMMIT_STORES-1:0] out_last;
  logic [COMMIT_STORES-1:0] out_go;
  logic [WindowSlots-1:0] window_valid;
  logic [WindowSlots-1:0][PA_W-1:GranuleLsb] window_granule;
  logic [WindowSlots-1:0][GRANULE_BYTES-1:0] window_mask;
  sq_id_t [WindowSlots-1:0] window_sq_id;
  logic stage_empty;

  // Mark SC entries and their outcome. The atomics unit sends the WRITE of a successful SC
  // itself, so an SC never enters the drain, and a failed one enters no write buffer either.
  logic [Depth-1:0] sc_q;
  logic [Depth-1:0] sc_success_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_q <= '0;
      sc_success_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (alloc_take[slot]) begin
          sc_q[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] <= alloc_sc_q[slot];
          sc_success_q[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] <= 1'b0;
        end
      end
      if (sc_done_valid_i && (wrap_q[sc_done_sq_id_i[SQ_IDX_W-1:0]] == sc_done_sq_id_i[SQ_ID_W-1]))
      begin
        sc_success_q[sc_done_sq_id_i[SQ_IDX_W-1:0]] <= sc_done_success_i;
      end
    end
  end

  csl_stb2_out #(
      .Cfg  (Cfg),
      .Parts(Parts)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_q),
      .head_part_i     (head_part_q),
      .commit_next_i   (commit_d),
      .valid_i         (valid_q),
      .committed_i     (committed_q),
      .wrap_i          (wrap_q),
      .split_i         (split_q),
      .sc_i            (sc_q),
      .sc_success_i    (sc_success_q),
      .pa_i            (part_pa),
      .va_i            (part_va),
      .mask_i          (part_mask),
      .data_i          (part_data),
      .bank_map_i      (bank_map_i),
      .go_o            (out_go),
      .index_o         (out_index),
      .part_o          (out_part),
      .last_o          (out_last),
      .drain_valid_o   (drain_valid_o),
      .drain_o         (drain_o),
      .drain_ready_i   (drain_ready_i),
      .wb_credit_i     (wb_credit_i),
      .wb_valid_o      (wb_valid_o),
      .wb_o            (wb_o),
      .wb_ready_i      (wb_ready_i),
      .window_valid_o  (window_valid),
      .window_granule_o(window_granule),
      .window_mask_o   (window_mask),
      .window_sq_id_o  (window_sq_id),
      .visible_sq_id_o (visible_sq_id_o),
      .stage_empty_o   (stage_empty)
  );

  assign empty_o = (head_q == tail_q) && stage_empty;

  // Pointers

  logic [1:0] entries_out;

  always_comb begin
    entries_out = 2'(out_go[0] && out_last[0]) + 2'(out_go[1] && out_last[1]);
    head_d = sq_add(head_q, 3'(entries_out));
    if (out_go[1]) begin
      head_part_d = !out_last[1];
    end else if (out_go[0]) begin
      head_part_d = !out_last[0];
    end else begin
      head_part_d = head_part_q;
    end
  end

  // Form the commit point for each commit count from the register, so that
  // the late count from the commit port only selects one
  sq_id_t [COMMIT_STORES:0] commit_step;

  always_comb begin
    for (int unsigned step = 0; step <= COMMIT_STORES; step++) begin
      commit_step[step] = sq_add(commit_q, 3'(step));
    end
    commit_d = commit_step[0];
    for (int unsigned step = 1; step <= COMMIT_STORES; step++) begin
      if (32'(commit_stores_i) == step) commit_d = commit_step[step];
    end
  end

  // Keep the entries at and above the head index as a mask, so that the
  // oldest-first finds need no compare with the head. The mask for each
  // number of entries leaving is formed from the registered head, and that
  // number only chooses one.
  always_comb begin
    logic [Depth-1:0] after_one;
    logic [Depth-1:0] after_two;
    logic [SQ_IDX_W-1:0] head;
    head = head_q[SQ_IDX_W-1:0];
    after_one = head_above_q;
    after_one[head] = 1'b0;
    if (head == SQ_IDX_W'(Depth - 1)) after_one = '1;
    after_two = after_one;
    after_two[sq_add(head_q, 3'd1) [SQ_IDX_W-1:0]] = 1'b0;
    if (head == SQ_IDX_W'(Depth - 2)) after_two = '1;
    unique case (entries_out)
      2'd1: head_above_d = after_one;
      2'd2: head_above_d = after_two;
      default: head_above_d = head_above_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_part_q <= 1'b0;
      commit_q <= '0;
      head_above_q <= '1;
    end else begin
      head_q <= head_d;
      head_part_q <= head_part_d;
      commit_q <= commit_d;
      head_above_q <= head_above_d;
    end
  end

  // The head stays on a split store until its last part has left STB2
  assign head_sq_id_o = head_q;

  // Show the entries that hold a store not yet committed, for the STB1 writes of pair copies
  assign uncommitted_o = valid_q & ~committed_q;
  assign wrap_o = wrap_q;

  // Entry state

  // Set up every registered allocation, and validate only those that the flush
  // keeps. A dropped allocation leaves idle part states in an entry that stays
  // invalid, which keeps the flush compare off the part states.
  logic [Depth-1:0] alloc;
  logic [Depth-1:0] alloc_kept;
  logic [Depth-1:0] alloc_wrap;

  always_comb begin
    alloc = '0;
    alloc_kept = '0;
    alloc_wrap = '0;
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (alloc_slot_q[slot]) begin
        alloc[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] = 1'b1;
        alloc_wrap[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] = alloc_sq_id_q[slot][SQ_ID_W-1];
      end
      if (alloc_take[slot]) alloc_kept[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    valid_d = valid_q;
    committed_d = committed_q | commit_mark;
    wrap_d = wrap_q;
    split_d = split_q;
    pending_d = pending_q;
    exc_d = exc_q;
    exc_part_d = exc_part_q;
    cause_d = cause_q;
    resolved_d = resolved_q;
    known_d = known_q;
    state_d = state_q;
    walk_d = walk_q;

    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic [Parts-1:0] fault_now;
      logic [Parts-1:0][CAUSE_W-1:0] fault_cause;
      fault_now   = '0;
      fault_cause = '0;

      // Allocate at dispatch
      if (alloc[entry]) begin
        valid_d[entry] = alloc_kept[entry];
        committed_d[entry] = 1'b0;
        wrap_d[entry] = alloc_wrap[entry];
        split_d[entry] = 1'b0;
        pending_d[entry] = 1'b0;
        exc_d[entry] = 1'b0;
        exc_part_d[entry] = 1'b0;
        resolved_d[entry] = '0;
        known_d[entry] = '0;
        for (int unsigned part = 0; part < Parts; part++) state_d[entry][part] = PART_IDLE;
      end

      if (valid_q[entry]) begin
        // Resolve parts whose walk has ended
        for (int unsigned part = 0; part < Parts; part++) begin
          if ((state_q[entry][part] == PART_WALK) && walk_done_valid_i &&
              (walk_q[entry][part] == walk_done_id_i)) begin
            if (walk_fault) begin
              state_d[entry][part] = PART_DONE;
              fault_now[part] = 1'b1;
              fault_cause[part] = walk_cause;
              resolved_d[entry][part] = 1'b1;
              if (!split_q[entry]) resolved_d[entry] = '1;
            end else begin
              state_d[entry][part] = PART_REPLAY;
            end
          end
        end

        // Write parts executed in E3
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (store_valid[bank] && (store_index[bank] == SQ_IDX_W'(entry))) begin
            split_d[entry] = e3_i[bank].uop.split;

            // Load the walk id whatever the outcome. It is read only in the
            // walk state, and an E3 write finds its part idle or sent.
            walk_d[entry][store_part[bank]] = e3_i[bank].tlb.walk_id;

            if (store_fault[bank]) begin
              state_d[entry][store_part[bank]] = PART_DONE;
              fault_now[store_part[bank]] = 1'b1;
              fault_cause[store_part[bank]] = store_cause[bank];
            end else if (store_woken[bank] && walk_fault) begin
              state_d[entry][store_part[bank]] = PART_DONE;
              fault_now[store_part[bank]] = 1'b1;
              fault_cause[store_part[bank]] = walk_cause;
            end else if (store_woken[bank]) begin
              state_d[entry][store_part[bank]] = PART_REPLAY;
            end else if (store_miss[bank]) begin
              state_d[entry][store_part[bank]] = PART_WALK;
            end else begin
              state_d[entry][store_part[bank]] = PART_DONE;
              known_d[entry][store_part[bank]] = 1'b1;
            end
            if (store_resolves[bank]) begin
              resolved_d[entry][store_part[bank]] = 1'b1;
              if (!e3_i[bank].uop.split) resolved_d[entry] = '1;
            end
          end
        end

        // Keep the fault of the lower part
        if (fault_now[0]) begin
          exc_d[entry] = 1'b1;
          exc_part_d[entry] = 1'b0;
          cause_d[entry] = fault_cause[0];
        end else if (fault_now[1] && !(exc_q[entry] && !exc_part_q[entry])) begin
          exc_d[entry] = 1'b1;
          exc_part_d[entry] = 1'b1;
          cause_d[entry] = fault_cause[1];
        end

        // Queue a completion that no E3 slot carries
        if ((&resolved_d[entry]) && !(&resolved_q[entry]) && !direct_entry[entry]) begin
          pending_d[entry] = 1'b1;
        end
      end

      // Leave toward the drain and the write buffers
      for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
        if (out_go[slot] && (out_index[slot] == SQ_IDX_W'(entry))) begin
          known_d[entry][out_part[slot]] = 1'b0;
          if (out_last[slot]) valid_d[entry] = 1'b0;
        end
      end

      // Remove on a flush. The part states are left as they are, because every
      // reader checks the valid bit and an allocation sets them idle, which
      // keeps the flush compare off the state registers.
      if (removed[entry]) begin
        valid_d[entry]   = 1'b0;
        pending_d[entry] = 1'b0;
      end
    end

    // Take the picked pending completion
    if (pending_take) pending_d = pending_d & ~pending_pick;

    // Mark parts handed to a replay slot
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        if (replay_sent[entry*Parts+part]) state_d[entry][part] = PART_SENT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      committed_q <= '0;
      wrap_q <= '0;
      split_q <= '0;
      pending_q <= '0;
      exc_q <= '0;
      exc_part_q <= '0;
      cause_q <= '{default: '0};
      resolved_q <= '{default: '0};
      known_q <= '{default: '0};
      state_q <= '{default: PART_IDLE};
      walk_q <= '{default: '0};
    end else begin
      valid_q <= valid_d;
      committed_q <= committed_d;
      wrap_q <= wrap_d;
      split_q <= split_d;
      pending_q <= pending_d;
      exc_q <= exc_d;
      exc_part_q <= exc_part_d;
      cause_q <= cause_d;
      resolved_q <= resolved_d;
      known_q <= known_d;
      state_q <= state_d;
      walk_q <= walk_d;
    end
  end

  // Payload written after dispatch and in E3
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (alloc_take[slot]) begin
        rob_q[alloc_sq_id_q[slot][SQ_IDX_W-1:0]]  <= alloc_rob_q[slot];
        size_q[alloc_sq_id_q[slot][SQ_IDX_W-1:0]] <= alloc_size_q[slot];
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (store_valid[bank]) begin
        lq_q[store_index[bank]]   <= e3_i[bank].uop.lq_id;
        nfs_q[store_index[bank]]  <= e3_i[bank].uop.nfs;
        skip_q[store_index[bank]] <= e3_i[bank].uop.skip_stb1;
      end
    end
  end

  // Write store parts into the flop array. The whole array is assigned so that
  // synthesis builds registers with four write ports, not a RAM.
  part_t part_d[Depth][Parts];

  always_comb begin
    part_d = part_q;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (store_valid[bank]) begin
        part_d[store_index[bank]][store_part[bank]] = '{
            pa: e3_i[bank].tlb.pa,
            va: e3_i[bank].uop.va,
            mask: e3_i[bank].uop.mask,
            data: e3_i[bank].uop.data
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // Load checks

  logic [PA_W-1:GranuleLsb] granule[Depth][Parts];
  logic [Depth-1:0] addressed;

  // A store has its address once every part is known or has left
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic first_left;
      first_left = head_part_q && (head_q[SQ_IDX_W-1:0] == SQ_IDX_W'(entry));
      addressed[entry] = (known_q[entry][0] || first_left) && (!split_q[entry] || known_q[entry][1]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        granule[entry][part] = part_q[entry][part].pa[PA_W-1:GranuleLsb];
      end
    end
  end

  csl_stb2_check #(
      .Cfg        (Cfg),
      .Parts      (Parts),
      .WindowSlots(WindowSlots)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e3_i             (e3_i),
      .ssbd_i           (ssbd_i),
      .entry_valid_i    (valid_q),
      .entry_wrap_i     (wrap_q),
      .entry_addressed_i(addressed),
      .known_i          (known_q),
      .granule_i        (granule),
      .mask_i           (part_mask),
      .window_valid_i   (window_valid),
      .window_granule_i (window_granule),
      .window_mask_i    (window_mask),
      .window_sq_id_i   (window_sq_id),
      .flush_valid_i    (flush_valid_i),
      .flush_lq_id_i    (flush_i.lq_id),
      .release_valid_o  (release_valid_o),
      .release_o        (release_o),
      .check_rsp_valid_o(check_rsp_valid_o),
      .check_rsp_o      (check_rsp_o)
  );

  // Assertions

`ifndef SYNTHESIS
  logic [CountW-1:0] occupancy;
  logic [CountW-1:0] committed_count;

  assign occupancy = sq_distance(head_q, tail_q);
  assign committed_count = sq_distance(head_q, commit_q);

  // The replay flops follow the entry state
  for (genvar entry = 0; entry < Depth; entry++) begin : g_due_assert
    for (genvar part = 0; part < Parts; part++) begin : g_part
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          replay_due_q[entry*Parts+part] ==
          (valid_q[entry] && (state_q[entry][part] == PART_REPLAY)));
    end
  end

  // The head mask marks the entries at and above the head index
  for (genvar entry = 0; entry < Depth; entry++) begin : g_above_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_above_q[entry] == (SQ_IDX_W'(entry) >= head_q[SQ_IDX_W-1:0]));
  end

  // Occupancy and pointer order
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= CountW'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_count <= occupancy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_q[SQ_IDX_W-1:0] < SQ_IDX_W'(Depth)) && (tail_q[SQ_IDX_W-1:0] < SQ_IDX_W'(Depth)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      valid_q
  ) + $countones(
      alloc_slot_q
  ) == 32'(occupancy));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      committed_q & valid_q
  ) == 32'(committed_count));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_ready_o |-> (CountW'(Depth) - occupancy) >= CountW'(DISPATCH_WIDTH));

  // Commit only executed stores without an exception, in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(commit_stores_i) <= 32'(occupancy - committed_count));
  for (genvar entry = 0; entry < Depth; entry++) begin : g_commit_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_mark[entry] |-> valid_q[entry] && (&resolved_q[entry]) && !exc_q[entry] &&
        !pending_q[entry]);
  end

  // Leave in program order, both sides together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid_o[0] |-> drain_o[0].sq_id == head_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid_o[1] |-> drain_valid_o[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) |out_go |-> committed_count != '0);

  // Stores in E3 name live entries and one slot writes each part
  for (genvar bank = 0; bank < Banks; bank++) begin : g_e3_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_valid[bank] |-> (store_index[bank] < SQ_IDX_W'(Depth)) &&
        valid_q[store_index[bank]] && !committed_q[store_index[bank]] &&
        (wrap_q[store_index[bank]] == e3_i[bank].uop.sq_id[SQ_ID_W-1]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_valid[bank] |-> e3_i[bank].tlb.hit || e3_i[bank].tlb.miss || store_fault[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_valid[bank] |->
        (state_q[store_index[bank]][store_part[bank]] inside {PART_IDLE, PART_SENT}));
    for (genvar peer = bank + 1; peer < Banks; peer++) begin : g_peer
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          store_valid[bank] && store_valid[peer] |->
          (store_index[bank] != store_index[peer]) || (store_part[bank] != store_part[peer]));
    end
  end

  // Name the parts that an STB1 may take other than by a pair copy: parts of held stores that
  // have neither translated nor wait for a walk. csl_lsu checks STB1 allocations against them.
  logic [Parts-1:0] stb1_open[Depth];

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        stb1_open[entry][part] = valid_q[entry] && !committed_q[entry] &&
            (state_q[entry][part] inside {PART_IDLE, PART_SENT});
      end
    end
  end

  // Fit the identifiers
  initial begin
    assert (Depth <= (1 << SQ_IDX_W) && Depth >= DISPATCH_WIDTH);
    assert (Cfg.window_entries >= COMMIT_STORES);
    assert (COMMIT_STORES == 2);
  end
`endif

endmodule
