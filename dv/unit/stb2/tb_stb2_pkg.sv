// STB2 testbench types

package tb_stb2_pkg;
  import csl_pkg::*;

  typedef enum int {
    PART_NOT_RUN,
    PART_WALK,
    PART_READY,
    PART_IN_PIPE,
    PART_DONE
  } tb_part_state_e;

  // One store as the reference model sees it
  class tb_store;
    int seq;
    rob_id_t rob_id;
    mem_size_e size;
    int parts;
    lq_id_t lq_id;
    bit nfs;
    bit skip_stb1;
    bit sc;
    bit sc_success;

    // Stimulus of each part
    va_t va[2];
    logic [GRANULE_BYTES-1:0] mask[2];
    logic [XLEN-1:0] data[2];

    // Progress of each part
    tb_part_state_e state[2];
    pa_t pa[2];
    bit fault[2];
    logic [CAUSE_W-1:0] cause[2];
    int known_cycle[2];
    int left_cycle[2];
    int walk[2];
    int ready_cycle[2];
    int pipe_bank[2];
    int pipe_cycle[2];

    // Completion and commit
    bit committed;
    bit completed;
    int complete_cycle;
    bit expect_complete;
    bit expect_exact;
    int due;
    logic [SLICES-1:0] slots;
    logic [SLICES-1:0] resolved_slots;
    bit resolved_by_walk;

    function new(int seq_value);
      seq = seq_value;
      for (int part = 0; part < 2; part++) begin
        state[part] = PART_NOT_RUN;
        fault[part] = 1'b0;
        cause[part] = '0;
        known_cycle[part] = -1;
        left_cycle[part] = -1;
        walk[part] = -1;
        ready_cycle[part] = -1;
        pipe_bank[part] = -1;
        pipe_cycle[part] = -1;
        pa[part] = '0;
      end
      committed = 1'b0;
      completed = 1'b0;
      complete_cycle = -1;
      expect_complete = 1'b0;
      expect_exact = 1'b0;
      due = -1;
      slots = '0;
      resolved_slots = '0;
      resolved_by_walk = 1'b0;
    endfunction

    function bit resolved();
      for (int part = 0; part < parts; part++) begin
        if (state[part] != PART_DONE) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit has_fault();
      for (int part = 0; part < parts; part++) begin
        if (fault[part]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int fault_part();
      for (int part = 0; part < parts; part++) begin
        if (fault[part]) return part;
      end
      return 0;
    endfunction

    function bit all_left();
      for (int part = 0; part < parts; part++) begin
        if (left_cycle[part] < 0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // A part that has left STB2
  typedef struct {
    int seq;
    int left_cycle;
    logic [PA_W-1:3] granule;
    logic [GRANULE_BYTES-1:0] mask;
  } tb_left_t;

endpackage
