// Cassiar-LSU load queue types

package csl_lq_pkg;

  import csl_pkg::*;

  localparam int unsigned LQ_PARTS = 2;
  localparam int unsigned LQ_TAG_W = SQ_ID_W;

  typedef logic [GRANULE_BYTES-1:0] byte_mask_t;
  typedef logic [GRANULE_BYTES-1:0][7:0] granule_data_t;
  typedef logic [PA_W-1:3] granule_t;
  typedef logic [LQ_TAG_W-1:0] wait_tag_t;

  // Bits of the first part's granule address that the carry into the second
  // part's granule flips, less one (XLEN - 3 when every bit flips)
  localparam int unsigned CARRY_W = $clog2(XLEN - 2);
  typedef logic [CARRY_W-1:0] carry_t;
  typedef logic [XLEN-1:3] va_granule_t;

  typedef enum logic [3:0] {
    PART_IDLE       = 4'd0,
    PART_PIPE       = 4'd1,
    PART_WAIT_FILL  = 4'd2,
    PART_WAIT_MSHR  = 4'd3,
    PART_WAIT_WALK  = 4'd4,
    PART_WAIT_STORE = 4'd5,
    PART_READY      = 4'd6,
    PART_DONE       = 4'd7,
    PART_CHECK      = 4'd8
  } part_state_e;

  // Result of one slice in cycle 4. Each entry matches it with the one-hot
  // entry registered beside the E3 record and its own state.
  typedef struct packed {
    logic               valid;
    logic               wrap;
    logic               is_return;
    logic               part;
    part_state_e        state;
    wait_tag_t          tag;
    logic               exception;
    logic [CAUSE_W-1:0] cause;
    logic               complete;
    logic               split;
    va_t                addr;
    sq_id_t             sq_id;
    logic               skip_stb1;
    granule_t           granule;
    carry_t             carry;
    byte_mask_t         mask;
    byte_mask_t         data_enable;
    granule_data_t      data;
  } lq_result_t;

  // Entry fields that a replay reads
  typedef struct packed {
    lq_id_t                    id;
    va_t                       addr;
    carry_t                    carry;
    mem_size_e                 size;
    logic                      is_unsigned;
    sq_id_t                    sq_id;
    logic                      skip_stb1;
    logic                      split;
    byte_mask_t [LQ_PARTS-1:0] mask;
    granule_data_t             value;
  } lq_replay_source_t;

  // STB2 check result of one slice in cycle 6
  typedef struct packed {
    logic                valid;
    logic                answer;
    logic                wrap;
    logic [LQ_IDX_W-1:0] index;
    logic                part;
    part_state_e         state;
    wait_tag_t           tag;
    logic                wait_store;
    logic                fail;
    logic                complete;
    logic                miss_fail;
  } lq_check_t;

  // Carry run of a split load: the lowest set bit of the second part's
  // granule address, or of the first part's inverted
  function automatic carry_t carry_of(va_t bits);
    carry_t run;
    run = carry_t'(XLEN - 3);
    for (int j = XLEN - 1; j >= 3; j--) begin
      if (bits[j]) run = carry_t'(j - 3);
    end
    return run;
  endfunction

  // Granule address of one part from the other's, by flipping the bits of
  // the carry run. It takes the place of an adder, which synthesis builds as
  // a long chain.
  function automatic va_granule_t carry_flip(va_granule_t other, carry_t run);
    va_granule_t flipped;
    for (int j = 3; j < XLEN; j++) begin
      flipped[j] = other[j] ^ (carry_t'(j - 3) <= run);
    end
    return flipped;
  endfunction

  // Bank that replays a load part. A replicated pair serves even entries on
  // its lower bank and odd ones on its upper bank.
  function automatic logic [SLICE_W-1:0] replay_bank(csl_cfg_t cfg, csl_bank_map_e map, va_t va,
                                                     logic odd);
    return home_bank(cfg, map, va) | SLICE_W'(pairs_replicated(cfg, map) && odd);
  endfunction

endpackage
