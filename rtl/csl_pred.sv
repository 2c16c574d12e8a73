// Cassiar-LSU predictors

module csl_pred
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter type predict_t = csl_predict_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic              dispatch_fire_i,
    input  csl_dispatch_t     dispatch_i,
    input  csl_dispatch_rsp_t dispatch_rsp_i,
    output predict_t          predict_o,

    // Outcomes of executing µops
    input csl_e3_t        [SLICES-1:0] e3_i,
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i,
    input logic           [SLICES-1:0] order_valid_i,
    input lq_id_t         [SLICES-1:0] order_lq_id_i,
    input sq_id_t         [SLICES-1:0] order_sq_id_i,

    // Retire and recovery
    input logic   [2:0] commit_loads_i,
    input logic   [1:0] commit_stores_i,
    input logic         flush_valid_i,
    input sq_id_t       flush_sq_id_i,

    // Bank map in force
    input csl_bank_map_e bank_map_i
);

  localparam int unsigned LqEntries = Cfg.lq_entries;
  localparam int unsigned SqEntries = Cfg.stb2_entries;
  localparam int unsigned BankW = $clog2(Cfg.bank_pred_entries);
  localparam int unsigned SetIndexW = $clog2(Cfg.store_set_entries);
  localparam int unsigned NfsW = $clog2(Cfg.nfs_entries);
  localparam int unsigned KeyW = (BankW > SetIndexW) ? ((BankW > NfsW) ? BankW : NfsW)
                                                    : ((SetIndexW > NfsW) ? SetIndexW : NfsW);
  localparam int unsigned BankBits = ((Cfg.variant == VARIANT_A) && (Cfg.banks == 4)) ? 2 : 1;
  localparam int unsigned TrainPorts = COMMIT_LOADS + COMMIT_STORES;
  localparam int unsigned FwdSources = SLICES * GRANULE_BYTES + SLICES;
  localparam int unsigned PathBitsHigh = 9;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [BankBits-1:0] bank_bits_t;

  typedef logic [BankBits-1:0][2:0] vote_t;

  // Index of a µop at dispatch
  typedef struct packed {
    key_t             key;
    logic [BankW-1:0] history;
  } trace_t;

  // What a µop saw at dispatch
  typedef struct packed {
    key_t             key;
    logic [BankW-1:0] history;
    vote_t            vote;
  } note_t;

  // A retiring µop
  typedef struct packed {
    logic       bank_valid;
    note_t      note;
    bank_bits_t bank;
  } retire_t;

  // Only the low PC bits and the bank bits of an address are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t key_of(logic [XLEN-1:0] pc);
    return pc[KeyW:1] ^ pc[2*KeyW:KeyW+1];
  endfunction

  function automatic bank_bits_t bank_bits_of(logic [XLEN-1:0] va);
    return bank_bits_t'(va[6+:BankBits]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic majority(logic [2:0] vote);
    return (vote[0] & vote[1]) | (vote[0] & vote[2]) | (vote[1] & vote[2]);
  endfunction

  // Dispatch slots
  logic [DISPATCH_WIDTH-1:0] slot_load;
  logic [DISPATCH_WIDTH-1:0] slot_store;
  logic [DISPATCH_WIDTH-1:0] slot_lq;
  logic [DISPATCH_WIDTH-1:0] slot_sq;
  key_t [DISPATCH_WIDTH-1:0] slot_key;
  trace_t [DISPATCH_WIDTH-1:0] slot_trace;
  logic [DISPATCH_WIDTH-1:0][BankBits-1:0] slot_bank;
  logic [DISPATCH_WIDTH-1:0] slot_nfs;
  logic [DISPATCH_WIDTH-1:0] slot_wait;
  sq_id_t [DISPATCH_WIDTH-1:0] slot_wait_sq_id;
  predict_t predict_d;

  // Records per LQ and SQ id, flop arrays
  trace_t [LqEntries-1:0] lq_trace;
  vote_t [LqEntries-1:0] lq_vote;
  logic [LqEntries-1:0] lq_train;
  logic [LqEntries-1:0] lq_resolved;
  bank_bits_t [LqEntries-1:0] lq_bank;
  trace_t [SqEntries-1:0] sq_trace;
  vote_t [SqEntries-1:0] sq_vote;
  logic [SqEntries-1:0] sq_train;
  logic [SqEntries-1:0] sq_resolved;
  bank_bits_t [SqEntries-1:0] sq_bank;
  logic [SqEntries-1:0] sq_wrap;
  logic [SqEntries-1:0] sq_needed;
  logic [SqEntries-1:0] sq_violated;
  key_t [SqEntries-1:0] sq_load_key;

  // Evidence from the slices
  logic [FwdSources-1:0] fwd_valid;
  sq_id_t [FwdSources-1:0] fwd_sq_id;
  logic [FwdSources-1:0] fwd_owned;
  logic [SLICES-1:0] order_valid_q;
  lq_id_t [SLICES-1:0] order_lq_id_q;
  sq_id_t [SLICES-1:0] order_sq_id_q;
  key_t [SLICES-1:0] order_load_key;
  logic [SLICES-1:0] order_owned;
  logic [SLICES-1:0] resolve_load;
  logic [SLICES-1:0] resolve_store;

  // Retire
  lq_id_t lq_head_q;
  sq_id_t sq_head_q;
  lq_id_t [COMMIT_LOADS-1:0] retire_lq_id;
  sq_id_t [COMMIT_STORES-1:0] retire_sq_id;
  logic [COMMIT_STORES-1:0] retire_store;
  retire_t [TrainPorts-1:0] retire_d;
  retire_t [TrainPorts-1:0] retire_q;
  logic [COMMIT_STORES-1:0] nfs_train_d;
  logic [COMMIT_STORES-1:0] nfs_train_q;
  logic [COMMIT_STORES-1:0] needed_d;
  logic [COMMIT_STORES-1:0] needed_q;
  logic [COMMIT_STORES-1:0] set_train_d;
  logic [COMMIT_STORES-1:0] set_train_q;
  key_t [COMMIT_STORES-1:0] load_key_d;
  key_t [COMMIT_STORES-1:0] load_key_q;

  // Table updates one cycle late
  retire_t [TrainPorts-1:0] retire_late_q;
  logic [COMMIT_STORES-1:0] nfs_train_late_q;
  logic [COMMIT_STORES-1:0] needed_late_q;
  logic [COMMIT_STORES-1:0] commit_late_q;
  sq_id_t [COMMIT_STORES-1:0] commit_sq_id_late_q;
  logic flush_late_q;
  sq_id_t flush_sq_id_late_q;

  // Decode the group
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_slot
    // Only the kind and the PC of a slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    csl_dispatch_slot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = dispatch_i.slot[k];
    assign slot_load[k] = slot.valid && (slot.op == MEM_LOAD);
    assign slot_store[k] = slot.valid && (slot.op == MEM_STORE);
    assign slot_lq[k] = slot.valid && (slot.op inside {MEM_LOAD, MEM_LR, MEM_AMO});
    assign slot_sq[k] = slot.valid && (slot.op inside {MEM_STORE, MEM_SC});
    assign slot_key[k] = key_of(slot.pc);
    assign slot_trace[k].key = slot_key[k];
  end

  // Path history, one PC parity bit for every load and store in dispatch order
  //
  // Each slot sees the bits of the older slots of its group, so a µop's
  // history does not depend on how the stream was grouped. Bank bits are not
  // used because retired ones lag the prediction by a varying distance and
  // predicted ones feed back, so T1 and T2 would seldom meet an index twice.
  logic [BankW-1:0] path_history_q;
  logic [DISPATCH_WIDTH:0][BankW-1:0] slot_history;

  assign slot_history[0] = path_history_q;
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_path
    assign slot_history[k+1] = (slot_load[k] || slot_store[k]) ?
        {slot_history[k][BankW-2:0], ^dispatch_i.slot[k].pc[PathBitsHigh:2]} : slot_history[k];
    assign slot_trace[k].history = slot_history[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_history_q <= '0;
    end else if (dispatch_fire_i) begin
      path_history_q <= slot_history[DISPATCH_WIDTH];
    end
  end

  // Register the group for the table lookups of the next cycle. The updates
  // of these tables are delayed by one cycle as well, so the lookup sees them
  // as they stood at the start of the dispatch cycle. This keeps the table
  // index and read off the dispatch port. Only the set table is read in the
  // dispatch cycle (see the store-set predictor below).
  logic group_fire_q;
  logic [DISPATCH_WIDTH-1:0] group_load_q;
  logic [DISPATCH_WIDTH-1:0] group_store_q;
  logic [DISPATCH_WIDTH-1:0] group_lq_q;
  logic [DISPATCH_WIDTH-1:0] group_sq_q;
  trace_t [DISPATCH_WIDTH-1:0] group_trace_q;
  lq_id_t [DISPATCH_WIDTH-1:0] group_lq_id_q;
  sq_id_t [DISPATCH_WIDTH-1:0] group_sq_id_q;
  csl_bank_map_e group_map_q;
  vote_t [DISPATCH_WIDTH-1:0] group_vote;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_fire_q  <= 1'b0;
      group_load_q  <= '0;
      group_store_q <= '0;
      group_lq_q    <= '0;
      group_sq_q    <= '0;
      group_map_q   <= MAP_FULL;
    end else begin
      group_fire_q  <= dispatch_fire_i;
      group_load_q  <= slot_load;
      group_store_q <= slot_store;
      group_lq_q    <= slot_lq;
      group_sq_q    <= slot_sq;
      group_map_q   <= bank_map_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      group_trace_q[k] <= slot_trace[k];
      group_lq_id_q[k] <= dispatch_rsp_i.slot[k].lq_id;
      group_sq_id_q[k] <= dispatch_rsp_i.slot[k].sq_id;
    end
  end

  // Bank bit predictors
  for (genvar j = 0; j < BankBits; j++) begin : g_bank_bit
    logic [DISPATCH_WIDTH-1:0][BankW-1:0] read_key;
    logic [DISPATCH_WIDTH-1:0][BankW-1:0] read_history;
    logic [DISPATCH_WIDTH-1:0][2:0] read_vote;
    logic [TrainPorts-1:0] train_valid;
    logic [TrainPorts-1:0][BankW-1:0] train_key;
    logic [TrainPorts-1:0][BankW-1:0] train_history;
    logic [TrainPorts-1:0][2:0] train_vote;
    logic [TrainPorts-1:0] train_outcome;

    for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_read
      assign read_key[k] = group_trace_q[k].key[BankW-1:0];
      assign read_history[k] = group_trace_q[k].history;
      assign group_vote[k][j] = read_vote[k];
      assign slot_bank[k][j] = majority(read_vote[k]);
    end

    for (genvar port = 0; port < TrainPorts; port++) begin : g_train
      assign train_valid[port] = retire_late_q[port].bank_valid;
      assign train_key[port] = retire_late_q[port].note.key[BankW-1:0];
      assign train_history[port] = retire_late_q[port].note.history;
      assign train_vote[port] = retire_late_q[port].note.vote[j];
      assign train_outcome[port] = retire_late_q[port].bank[j];
    end

    csl_pred_bank #(
        .Entries   (Cfg.bank_pred_entries),
        .ReadPorts (DISPATCH_WIDTH),
        .TrainPorts(TrainPorts)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .read_key_i     (read_key),
        .read_history_i (read_history),
        .read_vote_o    (read_vote),
        .train_valid_i  (train_valid),
        .train_key_i    (train_key),
        .train_history_i(train_history),
        .train_vote_i   (train_vote),
        .train_outcome_i(train_outcome)
    );
  end

  // Non-forwarding store predictor
  logic [DISPATCH_WIDTH-1:0][NfsW-1:0] nfs_read_key;
  logic [ COMMIT_STORES-1:0][NfsW-1:0] nfs_train_key;

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_nfs_read
    assign nfs_read_key[k] = group_trace_q[k].key[NfsW-1:0];
  end

  for (genvar c = 0; c < COMMIT_STORES; c++) begin : g_nfs_train
    assign nfs_train_key[c] = retire_late_q[COMMIT_LOADS+c].note.key[NfsW-1:0];
  end

  csl_pred_nfs #(
      .Entries   (Cfg.nfs_entries),
      .ReadPorts (DISPATCH_WIDTH),
      .TrainPorts(COMMIT_STORES)
  ) u_nfs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_key_i    (nfs_read_key),
      .read_nfs_o    (slot_nfs),
      .train_valid_i (nfs_train_late_q),
      .train_key_i   (nfs_train_key),
      .train_needed_i(needed_late_q)
  );

  // Store-set predictor. Its set table is read in the dispatch cycle and
  // trained without the extra delay, which takes that read off the output.
  logic [DISPATCH_WIDTH-1:0][SetIndexW-1:0] set_read_key;
  sq_id_t [DISPATCH_WIDTH-1:0] slot_sq_id;
  logic [COMMIT_STORES-1:0][SetIndexW-1:0] set_load_key;
  logic [COMMIT_STORES-1:0][SetIndexW-1:0] set_store_key;

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_set_read
    assign set_read_key[k] = slot_key[k][SetIndexW-1:0];
    assign slot_sq_id[k]   = group_sq_id_q[k];
  end

  for (genvar c = 0; c < COMMIT_STORES; c++) begin : g_set_train
    assign set_load_key[c]  = load_key_q[c][SetIndexW-1:0];
    assign set_store_key[c] = retire_q[COMMIT_LOADS+c].note.key[SetIndexW-1:0];
  end

  csl_pred_ssp #(
      .Entries(Cfg.store_set_entries)
  ) u_ssp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_key_i     (set_read_key),
      .dispatch_valid_i (group_fire_q),
      .slot_load_i      (group_load_q),
      .slot_store_i     (group_store_q),
      .slot_sq_id_i     (slot_sq_id),
      .wait_valid_o     (slot_wait),
      .wait_sq_id_o     (slot_wait_sq_id),
      .commit_valid_i   (commit_late_q),
      .commit_sq_id_i   (commit_sq_id_late_q),
      .flush_valid_i    (flush_late_q),
      .flush_sq_id_i    (flush_sq_id_late_q),
      .train_valid_i    (set_train_q),
      .train_load_key_i (set_load_key),
      .train_store_key_i(set_store_key)
  );

  // Drive the predictions of the registered group
  always_comb begin
    predict_d = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (group_fire_q && (group_load_q[k] || group_store_q[k])) begin
        predict_d.slot[k].valid = 1'b1;
        if (BankBits == 2 && map_banks(Cfg, group_map_q) == 2) begin
          predict_d.slot[k].bank = {1'b0, slot_bank[k][0]};
        end else if (BankBits == 2) begin
          predict_d.slot[k].bank = SLICE_W'(slot_bank[k]);
        end else if (Cfg.variant == VARIANT_B) begin
          predict_d.slot[k].bank = {slot_bank[k][0], 1'b0};
        end else begin
          predict_d.slot[k].bank = {1'b0, slot_bank[k][0]};
        end
        predict_d.slot[k].nfs = group_store_q[k] && slot_nfs[k];
        predict_d.slot[k].wait_valid = slot_wait[k];
        predict_d.slot[k].wait_sq_id = slot_wait_sq_id[k];
      end
    end
  end

  assign predict_o = predict_d;

  // Gather the stores that loads took bytes from or waited for
  for (genvar b = 0; b < SLICES; b++) begin : g_fwd
    for (genvar y = 0; y < GRANULE_BYTES; y++) begin : g_byte
      assign fwd_valid[b*GRANULE_BYTES+y] = e3_i[b].valid && (e3_i[b].uop.kind == UOP_LOAD) &&
          e3_i[b].fwd.stb1[y];
      assign fwd_sq_id[b*GRANULE_BYTES+y] = e3_i[b].fwd.sq_id[y];
    end

    assign fwd_valid[SLICES*GRANULE_BYTES+b] = check_rsp_valid_i[b] && check_rsp_i[b].wait_store;
    assign fwd_sq_id[SLICES*GRANULE_BYTES+b] = check_rsp_i[b].wait_sq_id;

    // Resolve the bank from the first part in E3
    assign resolve_load[b] = e3_i[b].valid && (e3_i[b].uop.kind == UOP_LOAD) && !e3_i[b].uop.part;
    assign resolve_store[b] = e3_i[b].valid && (e3_i[b].uop.kind == UOP_STORE) && !e3_i[b].uop.part;

    assign order_owned[b] = order_valid_q[b] &&
        (sq_wrap[order_sq_id_q[b][SQ_IDX_W-1:0]] == order_sq_id_q[b][SQ_ID_W-1]);
    assign order_load_key[b] = lq_trace[order_lq_id_q[b][LQ_IDX_W-1:0]].key;
  end

  // Register the ordering reports before they mark a store. The LQ search
  // and its flush mask take most of the cycle, so the load record is read and
  // the store marked in the next one. A store that retires while its report
  // is still registered takes the report from there, so training sees every
  // report from the cycle before the commit, as without the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= '0;
    end else begin
      order_valid_q <= order_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    order_lq_id_q <= order_lq_id_i;
    order_sq_id_q <= order_sq_id_i;
  end

  // Count evidence only for the store that holds the id now
  for (genvar x = 0; x < FwdSources; x++) begin : g_owned
    assign fwd_owned[x] = fwd_valid[x] &&
        (sq_wrap[fwd_sq_id[x][SQ_IDX_W-1:0]] == fwd_sq_id[x][SQ_ID_W-1]);
  end

  // LQ records, 4 allocation and 4 resolve write ports, 4 retire read ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_train <= '0;
      lq_resolved <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        if (resolve_load[b]) begin
          lq_resolved[e3_i[b].uop.lq_id[LQ_IDX_W-1:0]] <= 1'b1;
        end
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dispatch_fire_i && slot_lq[k]) begin
          lq_train[dispatch_rsp_i.slot[k].lq_id[LQ_IDX_W-1:0]] <= slot_load[k];
          lq_resolved[dispatch_rsp_i.slot[k].lq_id[LQ_IDX_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SLICES; b++) begin
      if (resolve_load[b]) begin
        lq_bank[e3_i[b].uop.lq_id[LQ_IDX_W-1:0]] <= bank_bits_of(e3_i[b].uop.va);
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_fire_i && slot_lq[k]) begin
        lq_trace[dispatch_rsp_i.slot[k].lq_id[LQ_IDX_W-1:0]] <= slot_trace[k];
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (group_fire_q && group_lq_q[k]) begin
        lq_vote[group_lq_id_q[k][LQ_IDX_W-1:0]] <= group_vote[k];
      end
    end
  end

  // SQ records, 4 allocation, 4 resolve, 36 mark and 4 report write ports, 2 retire read ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_train <= '0;
      sq_resolved <= '0;
      sq_wrap <= '0;
      sq_needed <= '0;
      sq_violated <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        if (resolve_store[b]) begin
          sq_resolved[e3_i[b].uop.sq_id[SQ_IDX_W-1:0]] <= 1'b1;
        end
        if (order_owned[b]) begin
          sq_violated[order_sq_id_q[b][SQ_IDX_W-1:0]] <= 1'b1;
        end
      end
      for (int x = 0; x < FwdSources; x++) begin
        if (fwd_owned[x]) begin
          sq_needed[fwd_sq_id[x][SQ_IDX_W-1:0]] <= 1'b1;
        end
      end

      // Allocation clears the marks of the previous store
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dispatch_fire_i && slot_sq[k]) begin
          sq_train[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= slot_store[k];
          sq_resolved[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= 1'b0;
          sq_wrap[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= dispatch_rsp_i.slot[k].sq_id[SQ_ID_W-1];
          sq_needed[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= 1'b0;
          sq_violated[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  // Keep the load of the last report, the highest slice winning
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SLICES; b++) begin
      if (resolve_store[b]) begin
        sq_bank[e3_i[b].uop.sq_id[SQ_IDX_W-1:0]] <= bank_bits_of(e3_i[b].uop.va);
      end
      if (order_owned[b]) begin
        sq_load_key[order_sq_id_q[b][SQ_IDX_W-1:0]] <= order_load_key[b];
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_fire_i && slot_sq[k]) begin
        sq_trace[dispatch_rsp_i.slot[k].sq_id[SQ_IDX_W-1:0]] <= slot_trace[k];
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (group_fire_q && group_sq_q[k]) begin
        sq_vote[group_sq_id_q[k][SQ_IDX_W-1:0]] <= group_vote[k];
      end
    end
  end

  // Name the µops that retire in this cycle
  assign retire_lq_id[0] = lq_head_q;
  for (genvar j = 1; j < COMMIT_LOADS; j++) begin : g_retire_lq_id
    assign retire_lq_id[j] = lq_inc(retire_lq_id[j-1], LqEntries);
  end

  assign retire_sq_id[0] = sq_head_q;
  for (genvar c = 1; c < COMMIT_STORES; c++) begin : g_retire_sq_id
    assign retire_sq_id[c] = sq_inc(retire_sq_id[c-1], SqEntries);
  end

  // Take the votes of a group still being written from the lookup
  vote_t [ COMMIT_LOADS-1:0] lq_vote_now;
  vote_t [COMMIT_STORES-1:0] sq_vote_now;

  always_comb begin
    for (int j = 0; j < COMMIT_LOADS; j++) begin
      lq_vote_now[j] = lq_vote[retire_lq_id[j][LQ_IDX_W-1:0]];
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (group_fire_q && group_lq_q[k] &&
            (group_lq_id_q[k][LQ_IDX_W-1:0] == retire_lq_id[j][LQ_IDX_W-1:0])) begin
          lq_vote_now[j] = group_vote[k];
        end
      end
    end
    for (int c = 0; c < COMMIT_STORES; c++) begin
      sq_vote_now[c] = sq_vote[retire_sq_id[c][SQ_IDX_W-1:0]];
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (group_fire_q && group_sq_q[k] &&
            (group_sq_id_q[k][SQ_IDX_W-1:0] == retire_sq_id[c][SQ_IDX_W-1:0])) begin
          sq_vote_now[c] = group_vote[k];
        end
      end
    end
  end

  // Take the registered reports of the retiring stores
  logic [COMMIT_STORES-1:0] violated_now;
  key_t [COMMIT_STORES-1:0] load_key_now;

  always_comb begin
    for (int c = 0; c < COMMIT_STORES; c++) begin
      violated_now[c] = sq_violated[retire_sq_id[c][SQ_IDX_W-1:0]];
      load_key_now[c] = sq_load_key[retire_sq_id[c][SQ_IDX_W-1:0]];
      for (int b = 0; b < SLICES; b++) begin
        if (order_owned[b] &&
            (order_sq_id_q[b][SQ_IDX_W-1:0] == retire_sq_id[c][SQ_IDX_W-1:0])) begin
          violated_now[c] = 1'b1;
          load_key_now[c] = order_load_key[b];
        end
      end
    end
  end

  // Read their records, loads first, then stores
  for (genvar j = 0; j < COMMIT_LOADS; j++) begin : g_retire_load
    logic [LQ_IDX_W-1:0] index;

    assign index = retire_lq_id[j][LQ_IDX_W-1:0];
    assign retire_d[j].bank_valid = (3'(j) < commit_loads_i) && lq_train[index] && lq_resolved[index];
    assign retire_d[j].note.key = lq_trace[index].key;
    assign retire_d[j].note.history = lq_trace[index].history;
    assign retire_d[j].note.vote = lq_vote_now[j];
    assign retire_d[j].bank = lq_bank[index];
  end

  for (genvar c = 0; c < COMMIT_STORES; c++) begin : g_retire_store
    logic [SQ_IDX_W-1:0] index;

    assign index = retire_sq_id[c][SQ_IDX_W-1:0];
    assign retire_store[c] = (2'(c) < commit_stores_i);
    assign retire_d[COMMIT_LOADS+c].bank_valid = retire_store[c] && sq_train[index] &&
        sq_resolved[index];
    assign retire_d[COMMIT_LOADS+c].note.key = sq_trace[index].key;
    assign retire_d[COMMIT_LOADS+c].note.history = sq_trace[index].history;
    assign retire_d[COMMIT_LOADS+c].note.vote = sq_vote_now[c];
    assign retire_d[COMMIT_LOADS+c].bank = sq_bank[index];
    assign nfs_train_d[c] = retire_store[c] && sq_train[index];
    assign needed_d[c] = sq_needed[index];
    assign set_train_d[c] = retire_store[c] && sq_train[index] && violated_now[c];
    assign load_key_d[c] = load_key_now[c];
  end

  // Advance past retired µops and train one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_head_q <= '0;
      sq_head_q <= '0;
      retire_q <= '0;
      nfs_train_q <= '0;
      needed_q <= '0;
      set_train_q <= '0;
      load_key_q <= '0;
    end else begin
      lq_head_q <= (commit_loads_i == '0) ? lq_head_q : lq_inc(
          retire_lq_id[2'(commit_loads_i-3'd1)], LqEntries
      );
      sq_head_q <= (commit_stores_i == '0) ? sq_head_q : sq_inc(
          retire_sq_id[1'(commit_stores_i-2'd1)], SqEntries
      );
      retire_q <= retire_d;
      nfs_train_q <= nfs_train_d;
      needed_q <= needed_d;
      set_train_q <= set_train_d;
      load_key_q <= load_key_d;
    end
  end

  // Delay every table update by one more cycle, to match the late lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_late_q <= '0;
      nfs_train_late_q <= '0;
      needed_late_q <= '0;
      commit_late_q <= '0;
      commit_sq_id_late_q <= '0;
      flush_late_q <= 1'b0;
      flush_sq_id_late_q <= '0;
    end else begin
      retire_late_q <= retire_q;
      nfs_train_late_q <= nfs_train_q;
      needed_late_q <= needed_q;
      commit_late_q <= retire_store;
      commit_sq_id_late_q <= retire_sq_id;
      flush_late_q <= flush_valid_i;
      flush_sq_id_late_q <= flush_sq_id_i;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  a_commit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_loads_i <= 3'(COMMIT_LOADS)) && (commit_stores_i <= 2'(COMMIT_STORES)));

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dispatch_fire_i && flush_valid_i));

  a_predict_after_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (predict_o != '0) |-> group_fire_q);

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_predict_check
    a_nfs_for_stores :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        predict_d.slot[k].nfs |-> group_store_q[k]);

    a_wait_for_loads :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        predict_d.slot[k].wait_valid |-> group_load_q[k]);
  end
`endif

endmodule
