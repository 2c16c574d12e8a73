// Atomics unit types

package csl_amo_pkg;
  import csl_pkg::*;

  localparam int unsigned AMO_ENTRIES = 1 << AMO_IDX_W;

  typedef logic [AMO_IDX_W-1:0] amo_idx_t;

  // One LR, SC, AMO or fence in flight
  typedef struct packed {
    mem_op_e                       op;
    mem_size_e                     size;
    logic                          aq;
    logic                          rl;
    amo_op_e                       amo_op;
    logic [3:0]                    pred;
    logic [3:0]                    succ;
    rob_id_t                       rob_id;
    lq_id_t                        lq_id;
    sq_id_t                        sq_id;
    logic                          va_seen;
    logic [XLEN-1:0]               va;
    logic                          misaligned;
    logic                          translated;
    pa_t                           pa;
    logic [GRANULE_BYTES-1:0][7:0] data;
    logic [GRANULE_BYTES-1:0]      mask;
    logic                          issued;
    logic                          walk_wait;
    walk_id_t                      walk_id;
    logic                          reissue;
    logic                          fault;
    logic [CAUSE_W-1:0]            fault_cause;
    logic [XLEN-1:0]               fault_tval;
    logic                          unit_done;
    logic                          lr_read;
    logic                          lr_intact;
    logic [XLEN-1:0]               lr_value;
    logic                          exc_sent;
  } amo_record_t;

  function automatic logic is_atomic_op(mem_op_e op);
    return op inside {MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO};
  endfunction

  function automatic logic is_fence_op(mem_op_e op);
    return (op == MEM_FENCE) || (op == MEM_FENCE_TSO);
  endfunction

  // Whether the flush that answers a redispatch request to these identifiers removes the record.
  // No fence is counted, because go never names a fence while an older load awaits its flush.
  function automatic logic redispatch_removes(amo_record_t rec, lq_id_t lq_id, sq_id_t sq_id);
    logic removed;
    unique case (rec.op)
      MEM_LR, MEM_AMO: removed = !lq_entry_older(rec.lq_id, lq_id);
      MEM_SC: removed = !sq_entry_older(rec.sq_id, sq_id);
      default: removed = 1'b0;
    endcase
    return removed;
  endfunction

  // Sign-extend the low bytes of a word or doubleword
  function automatic logic [XLEN-1:0] extend_value(logic [XLEN-1:0] raw, mem_size_e size);
    return (size == SIZE_W) ? {{32{raw[31]}}, raw[31:0]} : raw;
  endfunction

  function automatic logic misaligned_at(logic [2:0] offset, mem_size_e size);
    return (size == SIZE_D) ? (offset != 3'd0) : (offset[1:0] != 2'd0);
  endfunction

endpackage
