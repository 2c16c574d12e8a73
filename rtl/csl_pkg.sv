// Cassiar-LSU shared types

package csl_pkg;

  // Architectural widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned TAG_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned VPN_W = 36;
  localparam int unsigned PPN_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned GRANULE_BYTES = 8;
  localparam int unsigned ALIAS_W = 2;
  localparam int unsigned SET_W = 6;
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;

  // Identifier widths, sized for the largest supported queues
  localparam int unsigned LQ_IDX_W = 8;
  localparam int unsigned LQ_ID_W = LQ_IDX_W + 1;
  localparam int unsigned SQ_IDX_W = 7;
  localparam int unsigned SQ_ID_W = SQ_IDX_W + 1;
  localparam int unsigned AMO_IDX_W = 3;
  localparam int unsigned AMO_ID_W = AMO_IDX_W + 1;
  localparam int unsigned ROB_ID_W = 9;
  localparam int unsigned MSHR_ID_W = 4;
  localparam int unsigned WALK_ID_W = 2;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned DISPATCH_WIDTH = 4;
  localparam int unsigned COMMIT_LOADS = 4;
  localparam int unsigned COMMIT_STORES = 2;
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned CAUSE_W = 5;

  typedef logic [LQ_ID_W-1:0] lq_id_t;
  typedef logic [SQ_ID_W-1:0] sq_id_t;
  typedef logic [AMO_ID_W-1:0] amo_id_t;
  typedef logic [ROB_ID_W-1:0] rob_id_t;
  typedef logic [MSHR_ID_W-1:0] mshr_id_t;
  typedef logic [WALK_ID_W-1:0] walk_id_t;
  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [XLEN-1:0] va_t;

  // Configuration
  typedef enum logic {
    VARIANT_A = 1'b0,
    VARIANT_B = 1'b1
  } variant_e;

  typedef struct packed {
    variant_e    variant;
    int unsigned banks;
    int unsigned stb1_entries;
    int unsigned stb2_entries;
    int unsigned window_entries;
    int unsigned lq_entries;
    int unsigned mshr_entries;
    int unsigned drain_entries;
    int unsigned wb_entries;
    int unsigned wb_force_level;
    int unsigned dtlb_entries;
    int unsigned walks;
    int unsigned reroute_depth;
    int unsigned bank_pred_entries;
    int unsigned store_set_entries;
    int unsigned nfs_entries;
    int unsigned drain_timeout;
    logic        reset_tso;
  } csl_cfg_t;

  localparam csl_cfg_t CslCfgA = '{
      variant: VARIANT_A,
      banks: 4,
      stb1_entries: 16,
      stb2_entries: 112,
      window_entries: 8,
      lq_entries: 160,
      mshr_entries: 16,
      drain_entries: 8,
      wb_entries: 8,
      wb_force_level: 6,
      dtlb_entries: 64,
      walks: 4,
      reroute_depth: 6,
      bank_pred_entries: 1024,
      store_set_entries: 1024,
      nfs_entries: 512,
      drain_timeout: 64,
      reset_tso: 1'b0
  };

  localparam csl_cfg_t CslCfgB = '{
      variant: VARIANT_B,
      banks: 4,
      stb1_entries: 16,
      stb2_entries: 112,
      window_entries: 8,
      lq_entries: 160,
      mshr_entries: 16,
      drain_entries: 8,
      wb_entries: 8,
      wb_force_level: 6,
      dtlb_entries: 64,
      walks: 4,
      reroute_depth: 3,
      bank_pred_entries: 1024,
      store_set_entries: 1024,
      nfs_entries: 512,
      drain_timeout: 64,
      reset_tso: 1'b0
  };

  // Reduced queues and tables for the layout of the largest units
  localparam csl_cfg_t CslCfgLayoutA = '{
      variant: VARIANT_A,
      banks: 4,
      stb1_entries: 16,
      stb2_entries: 32,
      window_entries: 8,
      lq_entries: 32,
      mshr_entries: 16,
      drain_entries: 8,
      wb_entries: 8,
      wb_force_level: 6,
      dtlb_entries: 64,
      walks: 4,
      reroute_depth: 6,
      bank_pred_entries: 128,
      store_set_entries: 128,
      nfs_entries: 64,
      drain_timeout: 64,
      reset_tso: 1'b0
  };

  localparam csl_cfg_t CslCfgLayoutB = '{
      variant: VARIANT_B,
      banks: 4,
      stb1_entries: 16,
      stb2_entries: 32,
      window_entries: 8,
      lq_entries: 32,
      mshr_entries: 16,
      drain_entries: 8,
      wb_entries: 8,
      wb_force_level: 6,
      dtlb_entries: 64,
      walks: 4,
      reroute_depth: 3,
      bank_pred_entries: 128,
      store_set_entries: 128,
      nfs_entries: 64,
      drain_timeout: 64,
      reset_tso: 1'b0
  };

  // Small configuration for proofs
  localparam csl_cfg_t CslCfgFormal = '{
      variant: VARIANT_A,
      banks: 2,
      stb1_entries: 4,
      stb2_entries: 8,
      window_entries: 4,
      lq_entries: 8,
      mshr_entries: 2,
      drain_entries: 5,
      wb_entries: 2,
      wb_force_level: 2,
      dtlb_entries: 4,
      walks: 1,
      reroute_depth: 3,
      bank_pred_entries: 16,
      store_set_entries: 16,
      nfs_entries: 16,
      drain_timeout: 16,
      reset_tso: 1'b0
  };

  // Default configuration of the build
`ifdef CSL_CFG_LAYOUT
`ifdef CSL_VARIANT_B
  localparam csl_cfg_t CslCfgDefault = CslCfgLayoutB;
`else
  localparam csl_cfg_t CslCfgDefault = CslCfgLayoutA;
`endif
`elsif CSL_VARIANT_B
  localparam csl_cfg_t CslCfgDefault = CslCfgB;
`else
  localparam csl_cfg_t CslCfgDefault = CslCfgA;
`endif

  // Memory operations
  typedef enum logic [2:0] {
    MEM_LOAD      = 3'd0,
    MEM_STORE     = 3'd1,
    MEM_LR        = 3'd2,
    MEM_SC        = 3'd3,
    MEM_AMO       = 3'd4,
    MEM_FENCE     = 3'd5,
    MEM_FENCE_TSO = 3'd6
  } mem_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // Exception causes (RISC-V mcause values)
  localparam logic [CAUSE_W-1:0] CauseLoadMisaligned = 5'd4;
  localparam logic [CAUSE_W-1:0] CauseLoadAccess = 5'd5;
  localparam logic [CAUSE_W-1:0] CauseStoreMisaligned = 5'd6;
  localparam logic [CAUSE_W-1:0] CauseStoreAccess = 5'd7;
  localparam logic [CAUSE_W-1:0] CauseLoadPage = 5'd13;
  localparam logic [CAUSE_W-1:0] CauseStorePage = 5'd15;

  // Fence sets (bit order i, o, r, w from high to low)
  localparam int unsigned FENCE_W = 0;
  localparam int unsigned FENCE_R = 1;
  localparam int unsigned FENCE_O = 2;
  localparam int unsigned FENCE_I = 3;

  // Dispatch port
  typedef struct packed {
    logic            valid;
    mem_op_e         op;
    mem_size_e       size;
    logic            is_unsigned;
    logic            aq;
    logic            rl;
    amo_op_e         amo_op;
    logic [3:0]      fence_pred;
    logic [3:0]      fence_succ;
    rob_id_t         rob_id;
    logic [XLEN-1:0] pc;
  } csl_dispatch_slot_t;

  typedef struct packed {csl_dispatch_slot_t [DISPATCH_WIDTH-1:0] slot;} csl_dispatch_t;

  typedef struct packed {
    lq_id_t  lq_id;
    sq_id_t  sq_id;
    amo_id_t amo_id;
  } csl_dispatch_ids_t;

  typedef struct packed {csl_dispatch_ids_t [DISPATCH_WIDTH-1:0] slot;} csl_dispatch_rsp_t;

  // Predict port
  typedef struct packed {
    logic               valid;
    logic [SLICE_W-1:0] bank;
    logic               nfs;
    logic               wait_valid;
    sq_id_t             wait_sq_id;
  } csl_predict_slot_t;

  typedef struct packed {csl_predict_slot_t [DISPATCH_WIDTH-1:0] slot;} csl_predict_t;

  // Issue port, one per slice
  typedef struct packed {
    logic               is_store;
    mem_size_e          size;
    logic               is_unsigned;
    lq_id_t             lq_id;
    sq_id_t             sq_id;
    logic [XLEN-1:0]    base;
    logic [11:0]        offset;
    logic [XLEN-1:0]    store_data;
    logic [SLICE_W-1:0] pred_bank;
    logic               skip_stb1;
    logic               pair_issue;
    logic               nfs;
  } csl_issue_t;

  // Load data port, one per slice
  typedef struct packed {
    logic            cancel;
    lq_id_t          lq_id;
    logic [XLEN-1:0] data;
  } csl_load_data_t;

  // Complete port
  typedef struct packed {
    logic               valid;
    rob_id_t            rob_id;
    logic               exception;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]    tval;
    logic [XLEN-1:0]    value;
  } csl_complete_slot_t;

  typedef struct packed {
    csl_complete_slot_t [SLICES-1:0] load;
    csl_complete_slot_t [SLICES-1:0] other;
  } csl_complete_t;

  // Commit port
  typedef struct packed {
    logic [2:0] loads;
    logic [1:0] stores;
    logic       go;
    rob_id_t    go_rob_id;
  } csl_commit_t;

  // Redispatch and flush
  typedef struct packed {
    rob_id_t rob_id;
    lq_id_t  lq_id;
    sq_id_t  sq_id;
    logic    skip_stb1;
  } csl_redispatch_t;

  typedef struct packed {
    lq_id_t  lq_id;
    sq_id_t  sq_id;
    amo_id_t amo_id;
  } csl_flush_t;

  // Translation control
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef struct packed {
    logic              by_va;
    logic              by_asid;
    logic [XLEN-1:0]   va;
    logic [ASID_W-1:0] asid;
  } csl_sfence_t;

  typedef struct packed {
    logic              sv48;
    logic [ASID_W-1:0] asid;
    priv_e             priv;
    logic              sum;
    logic              mxr;
  } csl_xlate_t;

  // Walker port
  typedef struct packed {
    walk_id_t          id;
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
  } csl_ptw_req_t;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef struct packed {
    walk_id_t         id;
    logic [PPN_W-1:0] ppn;
    page_size_e       page_size;
    logic             d;
    logic             a;
    logic             g;
    logic             u;
    logic             x;
    logic             w;
    logic             r;
    logic             page_fault;
    logic             access_fault;
  } csl_ptw_rsp_t;

  // L2 request channel
  typedef enum logic [1:0] {
    L2_READ  = 2'd0,
    L2_WRITE = 2'd1,
    L2_AMO   = 2'd2
  } l2_req_op_e;

  typedef struct packed {
    l2_req_op_e                 op;
    line_t                      line;
    logic [ALIAS_W-1:0]         alias_bits;
    mshr_id_t                   mshr_id;
    logic [LINE_BYTES-1:0][7:0] data;
    logic [LINE_BYTES-1:0]      mask;
    amo_op_e                    amo_op;
    mem_size_e                  amo_size;
    logic [LINE_OFFSET_W-1:0]   amo_offset;
    logic [XLEN-1:0]            amo_operand;
    logic                       aq;
    logic                       rl;
  } csl_l2_req_t;

  // L2 response channel
  typedef enum logic [1:0] {
    L2_FILL      = 2'd0,
    L2_WRITE_ACK = 2'd1,
    L2_AMO_RESP  = 2'd2,
    L2_PROBE     = 2'd3
  } l2_rsp_op_e;

  typedef struct packed {
    l2_rsp_op_e                 op;
    mshr_id_t                   mshr_id;
    line_t                      line;
    logic [ALIAS_W-1:0]         alias_bits;
    logic [LINE_BYTES-1:0][7:0] data;
    logic                       error;
  } csl_l2_rsp_t;

  // Register bus
  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic                  write;
    logic [REG_DATA_W-1:0] wdata;
  } csl_reg_req_t;

  typedef struct packed {
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
  } csl_reg_rsp_t;

  // Slice micro-operation, granule contained after the address unit
  typedef enum logic [1:0] {
    UOP_LOAD   = 2'd0,
    UOP_STORE  = 2'd1,
    UOP_RETURN = 2'd2
  } uop_kind_e;

  typedef struct packed {
    uop_kind_e                     kind;
    mem_size_e                     size;
    logic                          is_unsigned;
    lq_id_t                        lq_id;
    sq_id_t                        sq_id;
    logic [XLEN-1:0]               va;
    logic [GRANULE_BYTES-1:0]      mask;
    logic [GRANULE_BYTES-1:0][7:0] data;
    logic                          split;
    logic                          part;
    logic                          skip_stb1;
    logic                          nfs;
    logic                          agu_fault;
    logic                          pair_copy;
  } csl_uop_t;

  // Translation result, registered into E3
  typedef struct packed {
    logic               hit;
    logic               miss;
    walk_id_t           walk_id;
    logic               fault;
    logic [CAUSE_W-1:0] cause;
    pa_t                pa;
  } csl_tlb_rsp_t;

  // Per-byte STB1 source of a load, with the SQ id of the supplying entry
  typedef struct packed {
    logic [GRANULE_BYTES-1:0]   stb1;
    sq_id_t [GRANULE_BYTES-1:0] sq_id;
  } csl_fwd_t;

  // Slice result in E3
  typedef struct packed {
    logic             valid;
    csl_uop_t         uop;
    csl_tlb_rsp_t     tlb;
    logic             hit;
    logic [WAY_W-1:0] way;
    csl_fwd_t         fwd;
  } csl_e3_t;

  // Slice result in E4, aligned load data
  typedef struct packed {
    logic                          valid;
    csl_uop_t                      uop;
    logic [XLEN-1:0]               data;
    logic [GRANULE_BYTES-1:0][7:0] raw;
  } csl_e4_t;

  // STB2 load check
  typedef struct packed {
    lq_id_t                   lq_id;
    sq_id_t                   sq_id;
    logic [PA_W-1:3]          granule;
    logic [GRANULE_BYTES-1:0] mask;
  } csl_check_req_t;

  typedef struct packed {
    lq_id_t lq_id;
    logic   pass;
    logic   wait_store;
    sq_id_t wait_sq_id;
  } csl_check_rsp_t;

  // Miss request from E3 and its answer
  typedef enum logic [1:0] {
    MISS_ALLOCATED = 2'd0,
    MISS_MERGED    = 2'd1,
    MISS_FULL      = 2'd2,
    MISS_RETRY     = 2'd3
  } miss_status_e;

  typedef struct packed {
    lq_id_t             lq_id;
    line_t              line;
    logic [ALIAS_W-1:0] alias_bits;
  } csl_miss_req_t;

  typedef struct packed {
    lq_id_t       lq_id;
    miss_status_e status;
    mshr_id_t     mshr_id;
  } csl_miss_rsp_t;

  // Fill into a bank
  typedef struct packed {
    mshr_id_t                   mshr_id;
    line_t                      line;
    logic [SET_W-1:0]           set;
    logic [LINE_BYTES-1:0][7:0] data;
    logic                       error;
  } csl_fill_t;

  // Fill finished, waiting loads may replay
  typedef struct packed {
    mshr_id_t mshr_id;
    logic     error;
  } csl_wake_t;

  // Probe into a bank
  typedef struct packed {
    line_t              line;
    logic [ALIAS_W-1:0] alias_bits;
  } csl_probe_t;

  // Committed store into a bank write buffer or the drain
  typedef struct packed {
    sq_id_t                        sq_id;
    pa_t                           pa;
    logic [ALIAS_W-1:0]            alias_bits;
    logic [GRANULE_BYTES-1:0]      mask;
    logic [GRANULE_BYTES-1:0][7:0] data;
    logic                          barrier;
  } csl_store_commit_t;

  // Store executed in E3, searched against younger loads
  typedef struct packed {
    sq_id_t                   sq_id;
    lq_id_t                   lq_id;
    logic [PA_W-1:3]          granule;
    logic [GRANULE_BYTES-1:0] mask;
  } csl_store_search_t;

  // Identifier arithmetic. Identifiers carry a wrap bit above the index.
  function automatic logic lq_older(lq_id_t a, lq_id_t b);
    return (a[LQ_ID_W-1] == b[LQ_ID_W-1]) ? (a[LQ_IDX_W-1:0] < b[LQ_IDX_W-1:0])
                                          : (a[LQ_IDX_W-1:0] > b[LQ_IDX_W-1:0]);
  endfunction

  function automatic logic sq_older(sq_id_t a, sq_id_t b);
    return (a[SQ_ID_W-1] == b[SQ_ID_W-1]) ? (a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0])
                                          : (a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0]);
  endfunction

  // Age of a live entry against a flush point or a boundary. When a queue is
  // full its tail has the head's index and the other wrap bit, and lq_older
  // would call the head younger than the tail, so an entry with the point's
  // index and the other wrap bit counts as a whole queue older.
  function automatic logic lq_entry_older(lq_id_t entry, lq_id_t point);
    if (entry[LQ_ID_W-1] == point[LQ_ID_W-1]) begin
      return entry[LQ_IDX_W-1:0] < point[LQ_IDX_W-1:0];
    end
    return entry[LQ_IDX_W-1:0] >= point[LQ_IDX_W-1:0];
  endfunction

  function automatic logic sq_entry_older(sq_id_t entry, sq_id_t point);
    if (entry[SQ_ID_W-1] == point[SQ_ID_W-1]) begin
      return entry[SQ_IDX_W-1:0] < point[SQ_IDX_W-1:0];
    end
    return entry[SQ_IDX_W-1:0] >= point[SQ_IDX_W-1:0];
  endfunction

  function automatic logic amo_entry_older(amo_id_t entry, amo_id_t point);
    if (entry[AMO_ID_W-1] == point[AMO_ID_W-1]) begin
      return entry[AMO_IDX_W-1:0] < point[AMO_IDX_W-1:0];
    end
    return entry[AMO_IDX_W-1:0] >= point[AMO_IDX_W-1:0];
  endfunction

  function automatic lq_id_t lq_inc(lq_id_t id, int unsigned depth);
    lq_id_t next;
    if (id[LQ_IDX_W-1:0] == LQ_IDX_W'(depth - 1)) begin
      next = {~id[LQ_ID_W-1], {LQ_IDX_W{1'b0}}};
    end else begin
      next = id + lq_id_t'(1);
    end
    return next;
  endfunction

  function automatic sq_id_t sq_inc(sq_id_t id, int unsigned depth);
    sq_id_t next;
    if (id[SQ_IDX_W-1:0] == SQ_IDX_W'(depth - 1)) begin
      next = {~id[SQ_ID_W-1], {SQ_IDX_W{1'b0}}};
    end else begin
      next = id + sq_id_t'(1);
    end
    return next;
  endfunction

  // Active bank map, switched by a bank fence
  typedef enum logic {
    MAP_FULL   = 1'b0,
    MAP_FENCED = 1'b1
  } csl_bank_map_e;

  // Address banks of a map, as bank_of and set_of take them
  function automatic int unsigned map_banks(csl_cfg_t cfg, csl_bank_map_e map);
    return (cfg.banks == 4 && cfg.variant == VARIANT_A && map == MAP_FULL) ? 4 : 2;
  endfunction

  // Bank and set selection from a virtual address
  function automatic logic [SLICE_W-1:0] bank_of(logic [XLEN-1:0] va, int unsigned banks);
    return (banks == 4) ? va[7:6] : {1'b0, va[6]};
  endfunction

  function automatic logic [SET_W-1:0] set_of(logic [XLEN-1:0] va, int unsigned banks);
    return (banks == 4) ? va[13:8] : va[12:7];
  endfunction

  // Set of a line held under an alias, from physical line address bits
  function automatic logic [SET_W-1:0] set_of_line(line_t line, logic [ALIAS_W-1:0] alias_bits,
                                                   int unsigned banks);
    return (banks == 4) ? {alias_bits, line[5:2]} : {alias_bits[0], line[5:1]};
  endfunction

  function automatic logic [ALIAS_W-1:0] alias_of(logic [XLEN-1:0] va, int unsigned banks);
    return (banks == 4) ? va[13:12] : {1'b0, va[12]};
  endfunction

  // Bank that takes the replays, fills and probes of an address. In variant B it is the lower
  // bank of the pair, which both maps keep active.
  function automatic logic [SLICE_W-1:0] home_bank(csl_cfg_t cfg, csl_bank_map_e map,
                                                   logic [XLEN-1:0] va);
    if (cfg.variant == VARIANT_B) return {va[6], 1'b0};
    return bank_of(va, map_banks(cfg, map));
  endfunction

  function automatic logic [SLICE_W-1:0] line_home_bank(csl_cfg_t cfg, csl_bank_map_e map,
                                                        line_t line);
    if (cfg.variant == VARIANT_B) return {line[0], 1'b0};
    return (map_banks(cfg, map) == 4) ? line[1:0] : {1'b0, line[0]};
  endfunction

  // Both banks of each variant B pair hold the same lines
  function automatic logic pairs_replicated(csl_cfg_t cfg, csl_bank_map_e map);
    return (cfg.variant == VARIANT_B) && (map == MAP_FULL);
  endfunction

  // Replacement and slot events exchanged by the two banks of a replicated pair
  typedef struct packed {
    logic             fill_ok;
    logic             probe_ok;
    logic             sq_ok;
    logic [WAY_W-1:0] victim;
    logic             touch;
    logic [SET_W-1:0] touch_set;
    logic [WAY_W-1:0] touch_way;
    logic             inval;
    logic [SET_W-1:0] inval_set;
    logic [WAY_W-1:0] inval_way;
  } csl_pair_t;

endpackage
