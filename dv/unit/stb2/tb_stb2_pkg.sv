// STB2 stimulus types

package tb_stb2_pkg;
  import csl_pkg::*;

  // One store as the stimulus drives it
  class tb_store;
    int seq;
    int dispatch_cycle;
    rob_id_t rob_id;
    mem_size_e size;
    int parts;
    lq_id_t lq_id;
    bit nfs;
    bit sc;
    bit sc_decided;
    int sc_decide_cycle;
    va_t va[2];
    logic [GRANULE_BYTES-1:0] mask[2];
    logic [XLEN-1:0] data[2];
    bit issued[2];
    bit completed;
    int complete_cycle;
    bit exception;
    bit committed;

    function new(int seq_value);
      seq = seq_value;
      parts = 1;
      issued[0] = 1'b0;
      issued[1] = 1'b0;
      completed = 1'b0;
      complete_cycle = -1;
      exception = 1'b0;
      committed = 1'b0;
      sc = 1'b0;
      sc_decided = 1'b0;
      sc_decide_cycle = -1;
    endfunction
  endclass

endpackage
