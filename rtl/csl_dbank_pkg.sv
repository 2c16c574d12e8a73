// Cassiar-LSU cache bank types

package csl_dbank_pkg;

  import csl_pkg::*;

  // Operation in a bank stage
  typedef enum logic [2:0] {
    OP_IDLE       = 3'd0,
    OP_UOP        = 3'd1,
    OP_FILL_READ  = 3'd2,
    OP_FILL_WRITE = 3'd3,
    OP_PROBE      = 3'd4,
    OP_WB_READ    = 3'd5,
    OP_WB_WRITE   = 3'd6,
    OP_WB_LOOK    = 3'd7
  } slot_op_e;

  // µop removed by a flush
  function automatic logic uop_removed(csl_flush_t flush, uop_kind_e kind, lq_id_t lq_id,
                                       sq_id_t sq_id);
    if (kind == UOP_STORE) begin
      return !sq_entry_older(sq_id, flush.sq_id);
    end
    return !lq_entry_older(lq_id, flush.lq_id);
  endfunction

endpackage
