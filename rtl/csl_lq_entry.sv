// Cassiar-LSU load queue entry

module csl_lq_entry
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter csl_cfg_t    Cfg   = CslCfgDefault,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, retire and flush
    input logic                               dispatch_fire_i,
    input csl_dispatch_t                      dispatch_i,
    input logic          [DISPATCH_WIDTH-1:0] slot_alloc_i,
    input lq_id_t        [DISPATCH_WIDTH-1:0] slot_id_i,
    input logic          [               2:0] commit_loads_i,
    input lq_id_t        [  COMMIT_LOADS-1:0] retire_id_i,
    input logic                               flushed_i,

    // Wake-up events
    input logic      [SLICES-1:0] wake_valid_i,
    input csl_wake_t [SLICES-1:0] wake_i,
    input logic                   mshr_freed_i,
    input logic                   walk_done_valid_i,
    input walk_id_t               walk_done_id_i,
    input logic                   walk_done_fault_i,
    input logic                   walk_done_access_i,
    input sq_id_t                 visible_sq_id_i,

    // Replay grants and slice results
    input logic       [SLICES-1:0] grant_i,
    input logic       [SLICES-1:0] grant_part_i,
    input logic       [SLICES-1:0] grant_return_i,
    input lq_result_t [SLICES-1:0] result_i,
    input logic       [SLICES-1:0] result_select_i,
    input lq_check_t  [SLICES-1:0] check_i,
    input logic                    fast_sent_i,

    // Ordering, redispatch and completion
    input logic   order_i,
    input logic   squash_i,
    input logic   take_i,
    input logic   completion_sent_i,
    input logic   last_sent_valid_i,
    input lq_id_t last_sent_i,

    // Views of the entry
    output logic                                           valid_o,
    output lq_id_t                                         id_o,
    output logic                                           halted_o,
    output logic                                           faulted_o,
    output logic                                           completed_o,
    output logic                                           busy_o,
    output logic               [LQ_PARTS-1:0]              ready_o,
    output logic               [LQ_PARTS-1:0]              woken_o,
    output logic               [LQ_PARTS-1:0]              done_o,
    output logic               [LQ_PARTS-1:0]              checking_o,
    output logic               [LQ_PARTS-1:0][SLICE_W-1:0] bank_o,
    output logic               [LQ_PARTS-1:0]              performed_o,
    output granule_t           [LQ_PARTS-1:0]              granule_o,
    output byte_mask_t         [LQ_PARTS-1:0]              mask_o,
    output logic                                           return_ready_o,
    output logic                                           completion_pending_o,
    output csl_complete_slot_t                             completion_o,
    output logic                                           cause_eligible_o,
    output csl_redispatch_t                                redispatch_o,
    output va_t                                            addr_o,
    output carry_t                                         carry_o,
    output mem_size_e                                      size_o,
    output logic                                           unsigned_o,
    output sq_id_t                                         sq_id_o,
    output logic                                           skip_stb1_o,
    output logic                                           split_o,
    output granule_data_t                                  value_o,

    // Bank map in force, a cycle ahead of the replay pickers' copy
    input csl_bank_map_e bank_map_i
);

  localparam logic [LQ_IDX_W-1:0] EntryIndex = LQ_IDX_W'(Index);
  localparam int unsigned SlotW = $clog2(DISPATCH_WIDTH);

  logic valid_q;
  logic valid_d;
  logic wrap_q;
  logic wrap_d;
  logic load_op_q;
  logic load_op_d;
  part_state_e [LQ_PARTS-1:0] state_q;
  part_state_e [LQ_PARTS-1:0] state_d;
  logic [LQ_PARTS-1:0] woken_q;
  logic [LQ_PARTS-1:0] woken_d;
  logic split_q;
  logic split_d;
  logic return_sent_q;
  logic return_sent_d;
  logic pending_q;
  logic pending_d;
  logic completed_q;
  logic completed_d;
  logic exception_q;
  logic exception_d;
  logic halted_q;
  logic halted_d;
  logic cause_q;
  logic taken_q;
  logic cause_d;
  logic skip_cause_q;
  logic skip_cause_d;
  logic deferred_q;
  logic deferred_d;

  rob_id_t rob_id_q;
  mem_size_e size_q;
  logic unsigned_q;
  va_t addr_q;
  va_t addr_d;
  carry_t carry_q;
  carry_t carry_d;
  logic [LQ_PARTS-1:0][SLICE_W-1:0] bank_q;
  sq_id_t sq_id_q;
  logic skip_stb1_q;
  granule_t [LQ_PARTS-1:0] granule_q;
  byte_mask_t [LQ_PARTS-1:0] mask_q;
  wait_tag_t [LQ_PARTS-1:0] tag_q;
  logic [CAUSE_W-1:0] exc_cause_q;
  granule_data_t value_q;

  logic alloc;
  logic [SlotW-1:0] alloc_slot;
  logic remove;
  logic [SLICES-1:0] result_hit;
  logic [SLICES-1:0] check_hit;
  logic [SLICES-1:0] miss_failed;
  logic check_failed;
  logic fault_allowed;
  sq_id_t sq_id_now;
  logic new_exception;
  logic [CAUSE_W-1:0] new_cause;
  logic new_part;
  logic [LQ_PARTS-1:0] part_fault;
  logic [LQ_PARTS-1:0][CAUSE_W-1:0] part_cause;
  logic take_fault;
  logic first_settled;
  logic second_faulted;
  logic [LQ_PARTS-1:0] granted;
  logic return_granted;
  part_state_e [LQ_PARTS-1:0] state_next;
  logic [LQ_PARTS-1:0] woken_next;
  logic return_sent_next;
  logic [LQ_PARTS-1:0] waiting;
  lq_id_t id;

  assign id = {wrap_q, EntryIndex};

  // Find the dispatch slot that takes this entry
  always_comb begin
    alloc = 1'b0;
    alloc_slot = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_fire_i && slot_alloc_i[k] && (slot_id_i[k][LQ_IDX_W-1:0] == EntryIndex)) begin
        alloc = 1'b1;
        alloc_slot = SlotW'(k);
      end
    end
  end

  // Remove on retire or flush
  always_comb begin
    remove = valid_q && flushed_i;
    for (int j = 0; j < COMMIT_LOADS; j++) begin
      if ((3'(j) < commit_loads_i) && (retire_id_i[j][LQ_IDX_W-1:0] == EntryIndex)) begin
        remove = 1'b1;
      end
    end
  end

  // Slice results and check results for this entry, and the store boundary
  always_comb begin
    sq_id_now = sq_id_q;
    for (int b = 0; b < SLICES; b++) begin
      // Match the result with the registered one-hot entry and the entry's
      // own state, which keeps the read of the entries off the result write
      result_hit[b] = result_i[b].valid && result_select_i[b] && (result_i[b].wrap == wrap_q) &&
          valid_q && !halted_q;
      if (result_hit[b] && !result_i[b].is_return) begin
        sq_id_now = result_i[b].sq_id;
      end
      // Match the answer with the entry's own state rather than the check's
      // view of it, which keeps the read of 160 entries off the redispatch pick
      check_hit[b] = check_i[b].answer && (check_i[b].index == EntryIndex) &&
          (check_i[b].wrap == wrap_q) && valid_q && !halted_q &&
          (state_q[check_i[b].part] == PART_CHECK);
      // A part that missed the cache keeps waiting when its check passes or
      // waits, because its replay is checked again, and halts the load when
      // it fails. The part state is left alone, so that a grant of this cycle
      // still decides it.
      miss_failed[b] = check_i[b].miss_fail && (check_i[b].index == EntryIndex) &&
          (check_i[b].wrap == wrap_q) && valid_q && !halted_q;
    end
  end

  // Merge the failed answers of this cycle
  always_comb begin
    check_failed = 1'b0;
    for (int b = 0; b < SLICES; b++) begin
      check_failed |= (check_hit[b] && check_i[b].fail) || miss_failed[b];
    end
  end

  // Decode the replay grants of this cycle
  always_comb begin
    granted = '0;
    return_granted = 1'b0;
    for (int b = 0; b < SLICES; b++) begin
      if (grant_i[b] && grant_return_i[b]) begin
        return_granted = 1'b1;
      end
      if (grant_i[b] && !grant_return_i[b]) begin
        granted[grant_part_i[b]] = 1'b1;
      end
    end
  end

  assign first_settled = state_q[0] inside {PART_DONE, PART_CHECK};

  // Collect the faults of each part, part 0 winning when both fault
  always_comb begin
    part_fault = '0;
    part_cause = '0;
    for (int p = 0; p < LQ_PARTS; p++) begin
      if (valid_q && !halted_q && (state_q[p] == PART_WAIT_WALK) && walk_done_valid_i &&
          (walk_done_id_i == tag_q[p][WALK_ID_W-1:0]) && (walk_done_fault_i || walk_done_access_i)) begin
        part_fault[p] = 1'b1;
        part_cause[p] = walk_done_access_i ? CauseLoadAccess : CauseLoadPage;
      end
      for (int k = 0; k < SLICES; k++) begin
        if (valid_q && !halted_q && (state_q[p] == PART_WAIT_FILL) && wake_valid_i[k] &&
            (wake_i[k].mshr_id == tag_q[p][MSHR_ID_W-1:0]) && wake_i[k].error) begin
          part_fault[p] = 1'b1;
          part_cause[p] = CauseLoadAccess;
        end
      end
    end
    for (int b = 0; b < SLICES; b++) begin
      if (result_hit[b] && !result_i[b].is_return && result_i[b].exception) begin
        part_fault[result_i[b].part] = 1'b1;
        part_cause[result_i[b].part] = result_i[b].cause;
      end
    end
  end

  assign new_exception = |part_fault;
  assign new_part = !part_fault[0];
  assign new_cause = part_fault[0] ? part_cause[0] : part_cause[1];

  // A failed answer wins over a fault of the same cycle. The load is then
  // requested and never completes, and it meets the fault again after its
  // redispatch.
  assign fault_allowed = !halted_q && !check_failed;

  // Next state before the grants
  always_comb begin
    valid_d = valid_q;
    wrap_d = wrap_q;
    load_op_d = load_op_q;
    state_next = state_q;
    woken_next = woken_q;
    split_d = split_q;
    return_sent_next = return_sent_q;
    pending_d = pending_q;
    completed_d = completed_q;
    exception_d = exception_q;
    halted_d = halted_q;
    cause_d = cause_q;
    skip_cause_d = skip_cause_q;
    deferred_d = deferred_q;

    // Wake waiting parts of a live entry, and park a part that faults idle,
    // where it never shows as performed and nothing wakes it again
    for (int p = 0; p < LQ_PARTS; p++) begin
      unique case (valid_q && !halted_q ? state_q[p] : PART_IDLE)
        PART_WAIT_FILL: begin
          if (part_fault[p]) begin
            state_next[p] = PART_IDLE;
          end
          for (int k = 0; k < SLICES; k++) begin
            if (wake_valid_i[k] && (wake_i[k].mshr_id == tag_q[p][MSHR_ID_W-1:0]) &&
                !wake_i[k].error) begin
              state_next[p] = PART_READY;
              woken_next[p] = 1'b1;
            end
          end
        end
        PART_WAIT_MSHR: begin
          if (mshr_freed_i) begin
            state_next[p] = PART_READY;
          end
        end
        PART_WAIT_WALK: begin
          if (walk_done_valid_i && (walk_done_id_i == tag_q[p][WALK_ID_W-1:0])) begin
            state_next[p] = (walk_done_fault_i || walk_done_access_i) ? PART_IDLE : PART_READY;
          end
        end
        PART_WAIT_STORE: begin
          if (sq_older(tag_q[p], visible_sq_id_i)) begin
            state_next[p] = PART_READY;
          end
        end
        default: ;
      endcase
    end

    // Apply slice results
    for (int b = 0; b < SLICES; b++) begin
      if (result_hit[b]) begin
        if (result_i[b].complete) begin
          pending_d = 1'b1;
        end
        if (!result_i[b].is_return) begin
          state_next[result_i[b].part] = result_i[b].state;
          split_d = result_i[b].split;
          if (!result_i[b].split) begin
            state_next[1] = PART_DONE;
          end
        end
      end
    end

    // Apply check results
    for (int b = 0; b < SLICES; b++) begin
      if (check_hit[b]) begin
        state_next[check_i[b].part] = check_i[b].state;
      end
    end
    if (check_failed) begin
      cause_d = 1'b1;
      skip_cause_d = 1'b1;
      halted_d = 1'b1;
    end

    // Complete with the first fault. A fault of the second part is held at
    // least a cycle, and until the first part has read the bank or faulted
    // itself, because the fault of the first part is the one reported when
    // both fault. The cycle keeps the E3 result off the address register.
    if (new_exception && fault_allowed && new_part) begin
      deferred_d = 1'b1;
    end else if ((new_exception || (deferred_q && first_settled)) && fault_allowed) begin
      exception_d = 1'b1;
      halted_d = 1'b1;
      pending_d = 1'b1;
      deferred_d = 1'b0;
    end

    // Store-load ordering and probe squash causes
    if (order_i || squash_i) begin
      cause_d = 1'b1;
    end

    // Clear the causes a cycle after the redispatch register takes them. The
    // entry is then the last request, and none of its causes counts until the
    // flush that removes it, so the delay keeps the pick off these registers.
    if (taken_q) begin
      cause_d = 1'b0;
      skip_cause_d = 1'b0;
    end

    if (completion_sent_i) begin
      pending_d   = 1'b0;
      completed_d = 1'b1;
    end

    // Completed from the check in C4
    if (fast_sent_i) begin
      completed_d = 1'b1;
    end

    if (remove) begin
      valid_d = 1'b0;
      pending_d = 1'b0;
      cause_d = 1'b0;
      halted_d = 1'b0;
      deferred_d = 1'b0;
    end

    // Allocate, AMO entries are completed by the atomics unit
    if (alloc) begin
      valid_d = 1'b1;
      wrap_d = slot_id_i[alloc_slot][LQ_ID_W-1];
      load_op_d = dispatch_i.slot[alloc_slot].op != MEM_AMO;
      split_d = 1'b0;
      pending_d = 1'b0;
      completed_d = dispatch_i.slot[alloc_slot].op == MEM_AMO;
      exception_d = 1'b0;
      halted_d = 1'b0;
      cause_d = 1'b0;
      skip_cause_d = 1'b0;
      deferred_d = 1'b0;
    end
  end

  assign take_fault = new_exception && fault_allowed;

  // Apply the grants last. The grant comes late through the bank arbiter,
  // which also sees the flush, so nothing else may follow it. A granted part
  // is ready, so no other event of this cycle names it. A free entry is held
  // idle instead of being set at allocation, which keeps the dispatch decode
  // off these registers too.
  always_comb begin
    for (int p = 0; p < LQ_PARTS; p++) begin
      state_d[p] = !valid_q ? PART_IDLE : granted[p] ? PART_PIPE : state_next[p];
      woken_d[p] = valid_q && !granted[p] && woken_next[p];
    end
    return_sent_d = valid_q && (return_granted || return_sent_next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      wrap_q <= 1'b0;
      load_op_q <= 1'b0;
      state_q <= {LQ_PARTS{PART_IDLE}};
      woken_q <= '0;
      split_q <= 1'b0;
      return_sent_q <= 1'b0;
      pending_q <= 1'b0;
      completed_q <= 1'b0;
      exception_q <= 1'b0;
      halted_q <= 1'b0;
      cause_q <= 1'b0;
      skip_cause_q <= 1'b0;
      deferred_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      wrap_q <= wrap_d;
      load_op_q <= load_op_d;
      state_q <= state_d;
      woken_q <= woken_d;
      split_q <= split_d;
      return_sent_q <= return_sent_d;
      pending_q <= pending_d;
      completed_q <= completed_d;
      exception_q <= exception_d;
      halted_q <= halted_d;
      cause_q <= cause_d;
      skip_cause_q <= skip_cause_d;
      deferred_q <= deferred_d;
      taken_q <= take_i;
    end
  end

  // Payload
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      rob_id_q <= dispatch_i.slot[alloc_slot].rob_id;
      size_q <= dispatch_i.slot[alloc_slot].size;
      unsigned_q <= dispatch_i.slot[alloc_slot].is_unsigned;
    end
    for (int b = 0; b < SLICES; b++) begin
      if (result_hit[b] && !result_i[b].is_return) begin
        sq_id_q <= result_i[b].sq_id;
        skip_stb1_q <= result_i[b].skip_stb1;
        granule_q[result_i[b].part] <= result_i[b].granule;
        mask_q[result_i[b].part] <= result_i[b].mask;
        tag_q[result_i[b].part] <= result_i[b].tag;
        for (int j = 0; j < GRANULE_BYTES; j++) begin
          if (result_i[b].data_enable[j]) begin
            value_q[j] <= result_i[b].data[j];
          end
        end
      end
      if (check_hit[b]) begin
        tag_q[check_i[b].part] <= check_i[b].tag;
      end
    end
    if (take_fault) begin
      exc_cause_q <= new_cause;
    end
    addr_q  <= addr_d;
    carry_q <= carry_d;
  end

  // Replace the address with the first byte of part 1 when its held fault is
  // due, to keep the carry flip off the completion pick. The address is also
  // replaced when a failed answer halts the load in that cycle, to keep the
  // answer off the address and bank registers, and the halted load never
  // replays or shows a tval.
  assign second_faulted = valid_q && !halted_q && first_settled && deferred_q;

  // Take the address and its carry run from either part
  always_comb begin
    addr_d  = addr_q;
    carry_d = carry_q;
    for (int b = 0; b < SLICES; b++) begin
      if (result_hit[b] && !result_i[b].is_return) begin
        addr_d  = result_i[b].addr;
        carry_d = result_i[b].carry;
      end
    end
    if (second_faulted) begin
      addr_d = {carry_flip(addr_q[XLEN-1:3], carry_q), 3'b000};
    end
  end

  // Register the replay bank of each part from the next address and the map
  // input. The pickers then see the bank that the map copy of the cycle
  // before gives, and no map logic lies in front of their search.
  always_ff @(posedge clk_i) begin
    bank_q[0] <= replay_bank(Cfg, bank_map_i, addr_d, EntryIndex[0]);
    bank_q[1] <= replay_bank(
        Cfg, bank_map_i, {carry_flip(addr_d[XLEN-1:3], carry_d), 3'b000}, EntryIndex[0]
    );
  end

  // Views
  assign valid_o = valid_q;
  assign id_o = id;
  assign halted_o = halted_q;
  assign faulted_o = exception_q || deferred_q;
  assign completed_o = completed_q;

  for (genvar p = 0; p < LQ_PARTS; p++) begin : g_part
    assign ready_o[p] = valid_q && !halted_q && (state_q[p] == PART_READY);
    assign woken_o[p] = woken_q[p];
    assign done_o[p] = state_q[p] == PART_DONE;
    assign checking_o[p] = state_q[p] == PART_CHECK;
    assign granule_o[p] = granule_q[p];
    assign mask_o[p] = mask_q[p];
    assign waiting[p] = state_q[p] inside {PART_IDLE, PART_WAIT_FILL, PART_WAIT_MSHR,
        PART_WAIT_WALK, PART_WAIT_STORE};
  end

  // A part that read the bank has performed, also while its check runs
  assign performed_o[0] = valid_q && load_op_q && !halted_q &&
      (state_q[0] inside {PART_DONE, PART_CHECK});
  assign performed_o[1] = valid_q && load_op_q && !halted_q && split_q &&
      (state_q[1] inside {PART_DONE, PART_CHECK});
  assign bank_o = bank_q;
  assign return_ready_o = valid_q && !halted_q && split_q && !return_sent_q &&
      (state_q[0] == PART_DONE) && (state_q[1] == PART_DONE);

  assign completion_pending_o = valid_q && pending_q;
  assign completion_o.valid = 1'b1;
  assign completion_o.rob_id = rob_id_q;
  assign completion_o.exception = exception_q;
  assign completion_o.cause = exception_q ? exc_cause_q : '0;
  assign completion_o.tval = exception_q ? addr_q : '0;
  assign completion_o.value = '0;

  // A squash of this cycle counts at once. A store ordering violation found in
  // cycle 4 counts from cycle 5 and reaches the port in cycle 6, when the
  // store completes, to keep the ordering search off the redispatch pick. A
  // failed check of this cycle joins after the pick, in the redispatch unit,
  // and counts here from the next cycle. Causes younger than the last request
  // wait for its flush. The flush of this cycle is applied after the pick, to
  // keep it off the search.
  assign cause_eligible_o = valid_q && (cause_q || squash_i) &&
      !(last_sent_valid_i && !lq_entry_older(
      id, last_sent_i
  ));
  assign redispatch_o.rob_id = rob_id_q;
  assign redispatch_o.lq_id = id;
  assign redispatch_o.sq_id = sq_id_now;
  assign redispatch_o.skip_stb1 = skip_cause_q;

  assign addr_o = addr_q;
  assign carry_o = carry_q;
  assign size_o = size_q;
  assign unsigned_o = unsigned_q;
  assign sq_id_o = sq_id_q;
  assign skip_stb1_o = skip_stb1_q;
  assign split_o = split_q;
  assign value_o = value_q;

  // Time since the last awaited event counts toward the replay bound
  assign busy_o = valid_q && load_op_q && !completed_q &&
      (pending_q || (!halted_q && !waiting[0] && !waiting[1]));

  // Assertions

`ifndef SYNTHESIS
  a_completed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(completed_q && pending_q));

  a_return_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_sent_q |-> split_q);

  a_unsplit_second_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !split_q |-> state_q[1] inside {PART_IDLE, PART_DONE});

  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |grant_i |-> valid_q && !halted_q);

  // Nothing but the grant moves a granted part
  for (genvar p = 0; p < LQ_PARTS; p++) begin : g_grant_check
    a_granted_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted[p] |-> (state_q[p] == PART_READY) && (state_next[p] == PART_READY));
  end

  // A held fault of the second part leaves the first part running
  a_deferred_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && deferred_q |-> split_q && !exception_q && (state_q[1] == PART_IDLE));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !valid_q);

  // The carry run gives the next granule to a second part that waits for a replay
  a_second_va :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o[1] |-> carry_flip(
      addr_q[XLEN-1:3], carry_q
  ) == addr_q[XLEN-1:3] + (XLEN - 3)'(1));

  // A fast completion follows a passing check of a whole load
  a_fast_from_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fast_sent_i |-> (|check_hit) && !split_q && !completed_q && !pending_q);

  // Each wait of a part names a younger store than the one before, so a
  // load completes after at most one check more than it has older stores.
  logic [LQ_PARTS-1:0] waited_q;
  wait_tag_t [LQ_PARTS-1:0] last_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
      last_wait_q <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        if (check_hit[b] && check_i[b].wait_store) begin
          waited_q[check_i[b].part] <= 1'b1;
          last_wait_q[check_i[b].part] <= check_i[b].tag;
        end
      end
      if (alloc) waited_q <= '0;
    end
  end

  for (genvar b = 0; b < SLICES; b++) begin : g_wait_check
    a_wait_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_hit[b] && check_i[b].wait_store && waited_q[check_i[b].part] |->
        sq_older(
        last_wait_q[check_i[b].part], check_i[b].tag
    ));

    // The entry's own match agrees with the check unit's view of the entry
    a_answer_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_i[b].answer && (check_i[b].index == EntryIndex) |-> check_i[b].valid == check_hit[b]);

    // A failed answer of a missed access finds its part still waiting
    a_miss_fail_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        miss_failed[b] |-> state_q[check_i[b].part] inside {PART_IDLE, PART_WAIT_FILL,
        PART_WAIT_MSHR, PART_READY});
  end

  // A load halted by a failed answer is requested and never completes
  logic check_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_failed_q <= 1'b0;
    end else if (remove || alloc) begin
      check_failed_q <= 1'b0;
    end else if (check_failed) begin
      check_failed_q <= 1'b1;
    end
  end

  a_failed_not_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_failed_q |-> !pending_q && !exception_q);
`endif

endmodule
