// Atomics record queue

module csl_amo_queue
  import csl_pkg::*;
  import csl_amo_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    input  lq_id_t        [DISPATCH_WIDTH-1:0] dispatch_lq_id_i,
    input  sq_id_t        [DISPATCH_WIDTH-1:0] dispatch_sq_id_i,
    output amo_id_t       [DISPATCH_WIDTH-1:0] dispatch_amo_id_o,
    output logic                               dispatch_ready_o,

    // Slice results and unit completions
    input  csl_e3_t            [SLICES-1:0] e3_i,
    input  csl_e4_t            [SLICES-1:0] e4_i,
    input  logic               [SLICES-1:0] load_ok_i,
    input  logic                            walk_done_valid_i,
    input  walk_id_t                        walk_done_id_i,
    input  logic                            walk_done_fault_i,
    input  logic                            walk_done_access_i,
    input  csl_complete_slot_t [SLICES-1:0] load_complete_i,
    output logic               [SLICES-1:0] load_complete_taken_o,
    input  csl_complete_slot_t [SLICES-1:0] store_complete_i,
    output logic               [SLICES-1:0] store_complete_taken_o,
    output logic               [SLICES-1:0] e3_amo_o,

    // Issued stores that are an SC or AMO
    input  logic   [SLICES-1:0] issue_store_i,
    input  logic   [SLICES-1:0] issue_ready_i,
    input  lq_id_t [SLICES-1:0] issue_lq_id_i,
    input  sq_id_t [SLICES-1:0] issue_sq_id_i,
    output logic   [SLICES-1:0] issue_atomic_o,

    // Probe acknowledgements
    input logic  probe_ack_i,
    input line_t probe_ack_line_i,

    // Flush
    input logic       flush_valid_i,
    input csl_flush_t flush_i,

    // Head record
    output logic        head_valid_o,
    output amo_record_t head_o,
    output logic        head_removed_o,
    input  logic        pop_i,
    input  logic        head_failed_i,

    // Exception completions
    output logic               exc_valid_o,
    output csl_complete_slot_t exc_o,
    output amo_idx_t           exc_index_o,
    input  logic               exc_taken_i,
    input  amo_idx_t           exc_taken_index_i,

    // Older fence, AMO or acquire not complete
    output logic   order_hold_valid_o,
    output lq_id_t order_hold_lq_id_o
);

  localparam int unsigned Entries = AMO_ENTRIES;

  amo_record_t [Entries-1:0] record_q;
  amo_record_t [Entries-1:0] record_d;
  amo_id_t head_q;
  amo_id_t tail_q;
  amo_id_t tail_d;
  amo_id_t count;

  // Dispatch slots that take a record
  logic [DISPATCH_WIDTH-1:0] slot_takes;
  amo_id_t [DISPATCH_WIDTH-1:0] slot_ptr;
  amo_id_t needed;

  // Records in front of the flush point
  amo_id_t flush_ahead;

  // Per-entry views
  logic [Entries-1:0] in_queue;
  logic [Entries-1:0] removed;
  logic [Entries-1:0] exc_ready;
  logic [Entries-1:0] holds_order;
  logic [Entries-1:0] issuing;
  logic [Entries-1:0] address_seen;
  amo_idx_t exc_index;
  logic exc_found;

  // Walk end
  logic walk_failed;
  logic [CAUSE_W-1:0] walk_cause;

  function automatic amo_idx_t idx(amo_id_t ptr);
    return ptr[AMO_IDX_W-1:0];
  endfunction

  // Count records and slots of the group
  assign count = tail_q - head_q;

  always_comb begin
    needed = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      slot_takes[slot] = dispatch_i.slot[slot].valid && is_atomic_op(dispatch_i.slot[slot].op);
      slot_ptr[slot] = tail_q + needed;
      needed = needed + amo_id_t'(slot_takes[slot]);
    end
  end

  // Give each slot its record id, or the id of the next record behind it
  assign dispatch_amo_id_o = slot_ptr;
  assign dispatch_ready_o  = (amo_id_t'(Entries) - count) >= needed;

  // Mark entries between head and tail
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      automatic amo_idx_t distance = amo_idx_t'(e) - idx(head_q);
      in_queue[e] = {1'b0, distance} < count;
    end
  end

  // Remove every record from the flush point on
  assign flush_ahead = flush_i.amo_id - head_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      automatic amo_idx_t distance = amo_idx_t'(e) - idx(head_q);
      removed[e] = flush_valid_i && in_queue[e] && ({1'b0, distance} >= flush_ahead);
    end
  end

  // Take the cause of a failed walk, which a store, SC and AMO share
  assign walk_failed = walk_done_fault_i || walk_done_access_i;
  assign walk_cause  = walk_done_access_i ? CauseStoreAccess : CauseStorePage;

  // Note AMOs accepted on an issue port
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      issuing[e] = 1'b0;
      for (int k = 0; k < SLICES; k++) begin
        if (in_queue[e] && (record_q[e].op == MEM_AMO) && issue_store_i[k] &&
            issue_ready_i[k] && (issue_lq_id_i[k] == record_q[e].lq_id) &&
            (issue_sq_id_i[k] == record_q[e].sq_id)) begin
          issuing[e] = 1'b1;
        end
      end
    end
  end

  // Update the records
  always_comb begin
    record_d = record_q;
    address_seen = '0;

    for (int e = 0; e < Entries; e++) begin
      automatic amo_record_t rec = record_q[e];

      if (issuing[e]) begin
        record_d[e].issued = 1'b1;
      end

      for (int b = 0; b < SLICES; b++) begin
        automatic csl_e3_t e3 = e3_i[b];
        automatic
        logic
        hit_lr = e3.valid && (e3.uop.kind == UOP_LOAD) && (rec.op == MEM_LR) &&
            (e3.uop.lq_id == rec.lq_id);
        automatic
        logic
        hit_store = e3.valid && (e3.uop.kind == UOP_STORE) &&
            ((rec.op == MEM_SC) || (rec.op == MEM_AMO)) && (e3.uop.lq_id == rec.lq_id) &&
            (e3.uop.sq_id == rec.sq_id);
        automatic logic first_part = !e3.uop.split || !e3.uop.part;

        // Capture the address of a part
        if (in_queue[e] && (hit_lr || hit_store)) begin
          if (first_part) begin
            address_seen[e] = 1'b1;
            record_d[e].issued = 1'b0;
            record_d[e].va_seen = 1'b1;
            record_d[e].va = e3.uop.va;
            record_d[e].misaligned = e3.uop.split || misaligned_at(e3.uop.va[2:0], rec.size);
          end else begin
            record_d[e].misaligned = 1'b1;
          end
          if (first_part && e3.tlb.hit && !e3.tlb.fault) begin
            record_d[e].translated = 1'b1;
            record_d[e].pa = e3.tlb.pa;
            record_d[e].data = e3.uop.data;
            record_d[e].mask = e3.uop.mask;
          end

          // Faults and walks of an AMO, which no other unit follows. A walk can end in the
          // cycle of the miss, when the lookup merged into a walk that was ending.
          if (rec.op == MEM_AMO) begin
            if (e3.tlb.fault && !record_q[e].fault) begin
              record_d[e].fault = 1'b1;
              record_d[e].fault_cause = e3.tlb.cause;
              record_d[e].fault_tval = e3.uop.va;
            end
            if (e3.tlb.miss && walk_done_valid_i && (walk_done_id_i == e3.tlb.walk_id)) begin
              if (walk_failed) begin
                record_d[e].fault = 1'b1;
                record_d[e].fault_cause = walk_cause;
                record_d[e].fault_tval = e3.uop.va;
              end else begin
                record_d[e].reissue = 1'b1;
              end
            end else if (e3.tlb.miss) begin
              record_d[e].walk_wait = 1'b1;
              record_d[e].walk_id   = e3.tlb.walk_id;
            end
          end
        end
      end

      // Take the LR value from a return that is not cancelled
      for (int b = 0; b < SLICES; b++) begin
        if (in_queue[e] && (rec.op == MEM_LR) && e4_i[b].valid && load_ok_i[b] &&
            (e4_i[b].uop.kind != UOP_STORE) && (e4_i[b].uop.lq_id == rec.lq_id)) begin
          record_d[e].lr_read   = 1'b1;
          record_d[e].lr_intact = 1'b1;
          record_d[e].lr_value  = extend_value(e4_i[b].data, rec.size);
        end
      end

      // End the walk of an AMO. A faulting walk installs nothing, so the AMO completes with
      // the fault, and after any other end it is dispatched again to look up the DTLB anew.
      if (rec.walk_wait && walk_done_valid_i && (walk_done_id_i == rec.walk_id)) begin
        record_d[e].walk_wait = 1'b0;
        if (walk_failed) begin
          record_d[e].fault = 1'b1;
          record_d[e].fault_cause = walk_cause;
          record_d[e].fault_tval = rec.va;
        end else begin
          record_d[e].reissue = 1'b1;
        end
      end

      // Break the LR read on an acknowledged probe of its line
      if (probe_ack_i && rec.translated && (rec.pa[PA_W-1:LINE_OFFSET_W] == probe_ack_line_i)) begin
        record_d[e].lr_intact = 1'b0;
      end

      // Note the completion of an LR by the LQ or of an SC by STB2
      for (int k = 0; k < SLICES; k++) begin
        automatic
        csl_complete_slot_t
        done = (rec.op == MEM_LR) ? load_complete_i[k] : store_complete_i[k];
        if (in_queue[e] && ((rec.op == MEM_LR) || (rec.op == MEM_SC)) &&
            done.valid && (done.rob_id == rec.rob_id)) begin
          record_d[e].unit_done = 1'b1;
          if (done.exception) begin
            record_d[e].fault = 1'b1;
            record_d[e].fault_cause = done.cause;
            record_d[e].fault_tval = done.tval;
          end
        end
      end

      if (exc_taken_i && (amo_idx_t'(e) == exc_taken_index_i)) begin
        record_d[e].exc_sent = 1'b1;
      end
      if (head_failed_i && (amo_idx_t'(e) == idx(head_q))) begin
        record_d[e].exc_sent = 1'b1;
      end

      // The slices discard an issued AMO on a flush whose store identifier equals its store
      // boundary, because they take it for a store. The record stays when the AMO is older
      // than the flush, so the AMO has to be dispatched again.
      if (flush_valid_i && in_queue[e] && !removed[e] && (rec.op == MEM_AMO) &&
          (rec.issued || issuing[e]) && !address_seen[e] &&
          !sq_entry_older(
              rec.sq_id, flush_i.sq_id
          )) begin
        record_d[e].issued  = 1'b0;
        record_d[e].reissue = 1'b1;
      end
    end

    // Write the new records
    if (dispatch_valid_i) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (slot_takes[slot]) begin
          automatic csl_dispatch_slot_t d = dispatch_i.slot[slot];
          automatic amo_record_t rec = '0;
          rec.op = d.op;
          rec.size = d.size;
          rec.aq = d.aq;
          rec.rl = d.rl;
          rec.amo_op = d.amo_op;
          rec.pred = d.fence_pred;
          rec.succ = d.fence_succ;
          rec.rob_id = d.rob_id;
          rec.lq_id = dispatch_lq_id_i[slot];
          rec.sq_id = dispatch_sq_id_i[slot];
          record_d[idx(slot_ptr[slot])] = rec;
        end
      end
    end
  end

  // Move the tail
  always_comb begin
    tail_d = tail_q;
    if (flush_valid_i) begin
      tail_d = flush_i.amo_id;
    end else if (dispatch_valid_i) begin
      tail_d = tail_q + needed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
    end else begin
      record_q <= record_d;
      tail_q   <= tail_d;
      if (pop_i) begin
        head_q <= head_q + amo_id_t'(1);
      end
    end
  end

  assign head_valid_o = count != '0;
  assign head_o = record_q[idx(head_q)];
  assign head_removed_o = head_valid_o && removed[idx(head_q)];

  // Find the oldest exception to report
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      automatic amo_record_t rec = record_q[e];
      automatic logic known = (rec.op == MEM_AMO) ? rec.va_seen : rec.unit_done;
      exc_ready[e] = in_queue[e] && !rec.exc_sent && !is_fence_op(rec.op) && known &&
          (rec.misaligned || rec.fault);
      holds_order[e] = in_queue[e] && !rec.exc_sent &&
          (is_fence_op(rec.op) || (rec.op == MEM_AMO) || rec.aq);
    end
  end

  always_comb begin
    exc_found = 1'b0;
    exc_index = '0;
    order_hold_valid_o = 1'b0;
    order_hold_lq_id_o = '0;
    for (int k = Entries - 1; k >= 0; k--) begin
      automatic amo_idx_t e = idx(head_q) + amo_idx_t'(k);
      if (exc_ready[e]) begin
        exc_found = 1'b1;
        exc_index = e;
      end
      if (holds_order[e]) begin
        order_hold_valid_o = 1'b1;
        order_hold_lq_id_o = (record_q[e].op inside {MEM_LR, MEM_AMO}) ?
            lq_inc(record_q[e].lq_id, Cfg.lq_entries) : record_q[e].lq_id;
      end
    end
  end

  always_comb begin
    automatic amo_record_t rec = record_q[exc_index];
    automatic logic load_kind = rec.op == MEM_LR;
    exc_valid_o = exc_found;
    exc_index_o = exc_index;
    exc_o = '0;
    exc_o.valid = exc_found;
    exc_o.rob_id = rec.rob_id;
    exc_o.exception = 1'b1;
    if (rec.misaligned) begin
      exc_o.cause = load_kind ? CauseLoadMisaligned : CauseStoreMisaligned;
      exc_o.tval  = rec.va;
    end else begin
      exc_o.cause = rec.fault_cause;
      exc_o.tval  = rec.fault_tval;
    end
  end

  // Claim the completions and E3 results that belong to records
  always_comb begin
    issue_atomic_o = '0;
    for (int e = 0; e < Entries; e++) begin
      for (int k = 0; k < SLICES; k++) begin
        if (in_queue[e] && (record_q[e].op inside {MEM_SC, MEM_AMO}) &&
            issue_store_i[k] && (issue_lq_id_i[k] == record_q[e].lq_id) &&
            (issue_sq_id_i[k] == record_q[e].sq_id)) begin
          issue_atomic_o[k] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    load_complete_taken_o = '0;
    store_complete_taken_o = '0;
    e3_amo_o = '0;
    for (int e = 0; e < Entries; e++) begin
      for (int k = 0; k < SLICES; k++) begin
        if (in_queue[e] && (record_q[e].op == MEM_LR) &&
            load_complete_i[k].valid && (load_complete_i[k].rob_id == record_q[e].rob_id)) begin
          load_complete_taken_o[k] = 1'b1;
        end
        if (in_queue[e] && (record_q[e].op == MEM_SC) &&
            store_complete_i[k].valid && (store_complete_i[k].rob_id == record_q[e].rob_id)) begin
          store_complete_taken_o[k] = 1'b1;
        end
        if (in_queue[e] && (record_q[e].op == MEM_AMO) && e3_i[k].valid &&
            (e3_i[k].uop.kind == UOP_STORE) && (e3_i[k].uop.lq_id == record_q[e].lq_id) &&
            (e3_i[k].uop.sq_id == record_q[e].sq_id)) begin
          e3_amo_o[k] = 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic reset_active;

  assign reset_active = !rst_ni;

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (reset_active)
    dispatch_valid_i |-> dispatch_ready_o);

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (reset_active) count <= amo_id_t'(Entries));

  a_flush_in_range :
  assert property (@(posedge clk_i) disable iff (reset_active)
    flush_valid_i |-> flush_ahead <= count);

  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (reset_active) pop_i |-> head_valid_o);

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !(flush_valid_i && dispatch_valid_i));

  a_no_pop_in_flush :
  assert property (@(posedge clk_i) disable iff (reset_active)
    flush_valid_i && pop_i |-> !removed[idx(
      head_q
  )]);
`endif

endmodule
