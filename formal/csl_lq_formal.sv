// Load queue proof harness

module csl_lq_formal
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgFormal
) (
    input logic clk_i,
    input logic rst_ni,

    // Core side
    input logic                dispatch_valid_i,
    input csl_dispatch_t       dispatch_i,
    input logic                redispatch_ready_i,
    input logic          [2:0] commit_loads_i,
    input logic                flush_valid_i,
    input csl_flush_t          flush_i,

    // Slice results
    input csl_e3_t        [SLICES-1:0] e3_i,
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i,
    input csl_e4_t        [SLICES-1:0] e4_i,
    input logic           [SLICES-1:0] release_i,

    // Misses, walks, stores and bank slots
    input logic          [SLICES-1:0] miss_rsp_valid_i,
    input csl_miss_rsp_t [SLICES-1:0] miss_rsp_i,
    input logic          [SLICES-1:0] wake_valid_i,
    input csl_wake_t     [SLICES-1:0] wake_i,
    input logic                       mshr_freed_i,
    input logic                       walk_done_valid_i,
    input walk_id_t                   walk_done_id_i,
    input logic                       walk_done_fault_i,
    input logic                       walk_done_access_i,
    input sq_id_t                     visible_sq_id_i,
    input logic          [SLICES-1:0] replay_ready_i,

    // Watched entry and part of the replay bound
    input logic [LQ_IDX_W-1:0] watch_entry_i,
    input logic                watch_part_i
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned CountW = 8;
  localparam int unsigned ReplaySlack = 2;
  // Compare the replay counts one bit wider, because the slack added to a count near
  // saturation would otherwise wrap to a small number
  localparam int unsigned SumW = CountW + 1;

  typedef logic [EntryW-1:0] entry_t;

  logic dispatch_ready;
  lq_id_t [DISPATCH_WIDTH-1:0] dispatch_lq_id;
  logic [SLICES-1:0] load_ok;
  logic [SLICES-1:0] replay_valid;
  csl_uop_t [SLICES-1:0] replay_uop;
  logic [SLICES-1:0] replay_wake;
  csl_complete_slot_t [SLICES-1:0] complete;
  logic redispatch_valid;
  csl_redispatch_t redispatch;
  logic ev_order_violation;
  logic ev_redispatch;
  logic [SLICES-1:0] order_valid;
  lq_id_t [SLICES-1:0] order_lq_id;
  sq_id_t [SLICES-1:0] order_sq_id;
  logic [SLICES-1:0] release_valid;

  csl_lq #(
      .Cfg(Cfg)
  ) u_lq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dispatch_valid_i    (dispatch_valid_i),
      .dispatch_i          (dispatch_i),
      .dispatch_ready_o    (dispatch_ready),
      .dispatch_lq_id_o    (dispatch_lq_id),
      .e3_i                (e3_i),
      .check_rsp_valid_i   (check_rsp_valid_i),
      .check_rsp_i         (check_rsp_i),
      .e4_i                (e4_i),
      .ssbd_i              (1'b0),
      .release_valid_i     (release_valid),
      .release_i           (release_i),
      .load_ok_o           (load_ok),
      .miss_rsp_valid_i    (miss_rsp_valid_i),
      .miss_rsp_i          (miss_rsp_i),
      .wake_valid_i        (wake_valid_i),
      .wake_i              (wake_i),
      .mshr_freed_i        (mshr_freed_i),
      .walk_done_valid_i   (walk_done_valid_i),
      .walk_done_id_i      (walk_done_id_i),
      .walk_done_fault_i   (walk_done_fault_i),
      .walk_done_access_i  (walk_done_access_i),
      .visible_sq_id_i     (visible_sq_id_i),
      .probe_valid_i       (1'b0),
      .probe_line_i        ('0),
      .tso_i               (1'b0),
      .hold_valid_i        (1'b0),
      .hold_lq_id_i        ('0),
      .replay_valid_o      (replay_valid),
      .replay_uop_o        (replay_uop),
      .replay_wake_o       (replay_wake),
      .replay_ready_i      (replay_ready_i),
      .complete_o          (complete),
      .redispatch_valid_o  (redispatch_valid),
      .redispatch_ready_i  (redispatch_ready_i),
      .redispatch_o        (redispatch),
      .commit_loads_i      (commit_loads_i),
      .flush_valid_i       (flush_valid_i),
      .flush_i             (flush_i),
      .order_valid_o       (order_valid),
      .order_lq_id_o       (order_lq_id),
      .order_sq_id_o       (order_sq_id),
      .ev_order_violation_o(ev_order_violation),
      .ev_redispatch_o     (ev_redispatch),
      .bank_map_i          (MAP_FULL),
      .replay_hold_i       (1'b0)
  );

  function automatic lq_id_t id_add(lq_id_t id, logic [2:0] amount);
    logic [LQ_IDX_W:0] sum;
    sum = {1'b0, id[LQ_IDX_W-1:0]} + (LQ_IDX_W + 1)'(amount);
    if (sum >= (LQ_IDX_W + 1)'(Entries)) begin
      return {~id[LQ_ID_W-1], LQ_IDX_W'(sum - (LQ_IDX_W + 1)'(Entries))};
    end
    return {id[LQ_ID_W-1], sum[LQ_IDX_W-1:0]};
  endfunction

  // Position after the head, which stays exact when the queue is full
  function automatic logic [LQ_IDX_W:0] position(lq_id_t id, lq_id_t head);
    logic [LQ_IDX_W:0] number;
    logic [LQ_IDX_W:0] first;
    number = (LQ_IDX_W + 1)'(id[LQ_IDX_W-1:0]) + (id[LQ_ID_W-1] ? (LQ_IDX_W + 1)'(Entries) : '0);
    first = (LQ_IDX_W + 1)'(head[LQ_IDX_W-1:0]) + (head[LQ_ID_W-1] ? (LQ_IDX_W + 1)'(Entries) : '0);
    return (number >= first) ? number - first : number + (LQ_IDX_W + 1)'(2 * Entries) - first;
  endfunction

  function automatic logic is_lq_op(csl_dispatch_slot_t slot);
    return slot.valid && (slot.op inside {MEM_LOAD, MEM_LR});
  endfunction

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Core model of the queue: allocation, completion, commit and flush
  logic [Entries-1:0] live_q;
  lq_id_t [Entries-1:0] id_q;
  logic [Entries-1:0] completed_q;
  logic [Entries-1:0] split_q;
  logic [Entries-1:0][LQ_PARTS-1:0] passed_q;
  logic [Entries-1:0] return_granted_q;
  logic [Entries-1:0] known_q;
  logic [Entries-1:0][LQ_PARTS-1:0] issued_q;
  logic [Entries-1:0][LQ_PARTS-1:0] replay_granted_q;
  lq_id_t head_q;
  lq_id_t tail_q;
  logic dispatch_fire;
  logic [Entries-1:0] allocate;
  logic [Entries-1:0] removed;
  logic [Entries-1:0] completes;
  logic [Entries-1:0] in_commit;

  assign dispatch_fire = dispatch_valid_i && dispatch_ready;

  always_comb begin
    allocate  = '0;
    removed   = '0;
    completes = '0;
    in_commit = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_fire && is_lq_op(dispatch_i.slot[k])) begin
        allocate[entry_t'(dispatch_lq_id[k][LQ_IDX_W-1:0])] = 1'b1;
      end
    end
    for (int j = 0; j < COMMIT_LOADS; j++) begin
      if (3'(j) < commit_loads_i) begin
        in_commit[entry_t'(id_add(head_q, 3'(j)))] = 1'b1;
      end
    end
    for (int i = 0; i < Entries; i++) begin
      removed[i] = in_commit[i] || (flush_valid_i && live_q[i] &&
                                    (position(id_q[i], head_q) >= position(flush_i.lq_id, head_q)));
    end
    for (int k = 0; k < SLICES; k++) begin
      if (complete[k].valid) begin
        completes[entry_t'(complete[k].rob_id[LQ_IDX_W-1:0])] = 1'b1;
      end
    end
  end

  // Record the latest access of every part, passed when it read the cache,
  // hit the DTLB without a fault and passed its check
  logic [SLICES-1:0] e3_valid_q;
  csl_e3_t [SLICES-1:0] e3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        e3_valid_q[b] <= e3_i[b].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    e3_q <= e3_i;
  end

  // STB2 gives a release decision for every translated load in cycle 4
  for (genvar b = 0; b < SLICES; b++) begin : g_release
    assign release_valid[b] = e3_valid_q[b] && (e3_q[b].uop.kind == UOP_LOAD) && e3_q[b].tlb.hit &&
        !e3_q[b].tlb.fault && !e3_q[b].uop.agu_fault;
  end

  logic   [SLICES-1:0] access_hit;
  logic   [SLICES-1:0] access_translated;
  logic   [SLICES-1:0] access_read;
  entry_t [SLICES-1:0] access_entry;

  for (genvar b = 0; b < SLICES; b++) begin : g_access
    assign access_entry[b] = entry_t'(e3_q[b].uop.lq_id[LQ_IDX_W-1:0]);
    assign access_hit[b] = e3_valid_q[b] && (e3_q[b].uop.kind == UOP_LOAD) &&
        live_q[access_entry[b]] && (id_q[access_entry[b]] == e3_q[b].uop.lq_id);
    assign access_translated[b] = e3_q[b].tlb.hit && !e3_q[b].tlb.fault && !e3_q[b].uop.agu_fault;
    assign access_read[b] = access_translated[b] && e3_q[b].hit;
  end

  // Follow each translated access to its check answer in cycle 6, and note
  // the accesses that read the cache
  logic   [SLICES-1:0][1:0] asked_q;
  logic   [SLICES-1:0][1:0] checked_q;
  lq_id_t [SLICES-1:0][1:0] checked_id_q;
  logic   [SLICES-1:0][1:0] checked_part_q;
  logic   [SLICES-1:0]      check_passed;
  entry_t [SLICES-1:0]      check_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q   <= '0;
      checked_q <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        asked_q[b][0]   <= access_hit[b] && access_translated[b];
        asked_q[b][1]   <= asked_q[b][0];
        checked_q[b][0] <= access_hit[b] && access_read[b];
        checked_q[b][1] <= checked_q[b][0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SLICES; b++) begin
      checked_id_q[b][0]   <= e3_q[b].uop.lq_id;
      checked_part_q[b][0] <= e3_q[b].uop.part;
      checked_id_q[b][1]   <= checked_id_q[b][0];
      checked_part_q[b][1] <= checked_part_q[b][0];
    end
  end

  for (genvar b = 0; b < SLICES; b++) begin : g_checked
    assign check_entry[b] = entry_t'(checked_id_q[b][1][LQ_IDX_W-1:0]);
    assign check_passed[b] = checked_q[b][1] && check_rsp_valid_i[b] && check_rsp_i[b].pass &&
        live_q[check_entry[b]] && (id_q[check_entry[b]] == checked_id_q[b][1]);
  end

  // A load that passes its check in cycle 6 completes in the same cycle
  logic [Entries-1:0][LQ_PARTS-1:0] passed_now;

  always_comb begin
    passed_now = passed_q;
    for (int b = 0; b < SLICES; b++) begin
      if (check_passed[b]) begin
        passed_now[check_entry[b]][checked_part_q[b][1]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      id_q <= '0;
      completed_q <= '0;
      split_q <= '0;
      passed_q <= '0;
      return_granted_q <= '0;
      known_q <= '0;
      issued_q <= '0;
      replay_granted_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        if (access_hit[b]) begin
          passed_q[access_entry[b]][e3_q[b].uop.part] <= 1'b0;
        end
        if (check_passed[b]) begin
          passed_q[check_entry[b]][checked_part_q[b][1]] <= 1'b1;
        end
        if (replay_valid[b] && replay_ready_i[b]) begin
          if (replay_uop[b].kind == UOP_RETURN) begin
            return_granted_q[entry_t'(replay_uop[b].lq_id[LQ_IDX_W-1:0])] <= 1'b1;
          end else begin
            replay_granted_q[entry_t'(replay_uop[b].lq_id[LQ_IDX_W-1:0])][replay_uop[b].part] <=
                1'b1;
          end
        end
        if (e3_i[b].valid && (e3_i[b].uop.kind == UOP_RETURN)) begin
          return_granted_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])] <= 1'b0;
        end
        if (e3_i[b].valid && (e3_i[b].uop.kind == UOP_LOAD)) begin
          known_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])] <= 1'b1;
          split_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])] <= e3_i[b].uop.split;
          if (issued_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])][e3_i[b].uop.part]) begin
            replay_granted_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])][e3_i[b].uop.part] <= 1'b0;
          end
          issued_q[entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0])][e3_i[b].uop.part] <= 1'b1;
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (completes[i]) begin
          completed_q[i] <= 1'b1;
        end
        if (removed[i]) begin
          live_q[i] <= 1'b0;
        end
        if (allocate[i]) begin
          live_q[i] <= 1'b1;
          completed_q[i] <= 1'b0;
          split_q[i] <= 1'b0;
          passed_q[i] <= '0;
          return_granted_q[i] <= 1'b0;
          known_q[i] <= 1'b0;
          issued_q[i] <= '0;
          replay_granted_q[i] <= '0;
        end
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dispatch_fire && is_lq_op(dispatch_i.slot[k])) begin
          id_q[entry_t'(dispatch_lq_id[k][LQ_IDX_W-1:0])] <= dispatch_lq_id[k];
        end
      end
      head_q <= id_add(head_q, commit_loads_i);
      if (flush_valid_i) begin
        tail_q <= flush_i.lq_id;
      end else if (dispatch_fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          if (is_lq_op(dispatch_i.slot[k])) begin
            tail_q <= id_add(dispatch_lq_id[k], 3'd1);
          end
        end
      end
    end
  end

  // Environment
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Dispatch loads, LR and non-queue operations, never in a flush cycle. The ROB id
  // names the LQ id, so that a completion identifies its entry.
  assume property (@(posedge clk_i) !(dispatch_valid_i && flush_valid_i));
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_dispatch
    assume property (@(posedge clk_i) !dispatch_i.slot[k].valid ||
        (dispatch_i.slot[k].op != MEM_AMO));
    assume property (@(posedge clk_i) dispatch_i.slot[k].rob_id == rob_id_t'(dispatch_lq_id[k]));
  end

  // Retire completed loads from the head, never beside a redispatch request or a flush
  assume property (@(posedge clk_i) commit_loads_i <= 3'(COMMIT_LOADS));
  assume property (@(posedge clk_i) (commit_loads_i == '0) || (!redispatch_valid &&
      !flush_valid_i));
  for (genvar j = 0; j < COMMIT_LOADS; j++) begin : g_commit
    assume property (@(posedge clk_i) !(3'(j) < commit_loads_i) || (live_q[entry_t'(id_add(
        head_q, 3'(j)
    ))] && completed_q[entry_t'(id_add(
        head_q, 3'(j)
    ))]));
  end

  // Flush to the tail or to a live entry
  logic flush_target_live;

  always_comb begin
    flush_target_live = flush_i.lq_id == tail_q;
    for (int i = 0; i < Entries; i++) begin
      if (live_q[i] && (id_q[i] == flush_i.lq_id)) begin
        flush_target_live = 1'b1;
      end
    end
  end

  assume property (@(posedge clk_i) !flush_valid_i || flush_target_live);

  // Slice results name live entries. A part reaches E3 once from issue and then
  // once after every replay grant, a return follows its grant, a second part needs
  // a split load, and an entry has at most one access a cycle.
  for (genvar b = 0; b < SLICES; b++) begin : g_e3
    logic   load_like;
    entry_t entry;

    assign load_like = e3_i[b].valid && (e3_i[b].uop.kind != UOP_STORE);
    assign entry = entry_t'(e3_i[b].uop.lq_id[LQ_IDX_W-1:0]);

    assume property (@(posedge clk_i) e3_i[b].uop.kind != 2'd3);
    assume property (@(posedge clk_i) !load_like || (live_q[entry] &&
        (id_q[entry] == e3_i[b].uop.lq_id)));
    assume property (@(posedge clk_i) !load_like || (e3_i[b].uop.kind != UOP_RETURN) ||
        return_granted_q[entry]);
    assume property (@(posedge clk_i) !load_like || !e3_i[b].uop.part || e3_i[b].uop.split);
    assume property (@(posedge clk_i) !load_like || (e3_i[b].uop.kind == UOP_RETURN) ||
        !known_q[entry] || (e3_i[b].uop.split == split_q[entry]));
    assume property (@(posedge clk_i) !load_like || (e3_i[b].uop.kind == UOP_RETURN) ||
        !issued_q[entry][e3_i[b].uop.part] || replay_granted_q[entry][e3_i[b].uop.part]);
    for (genvar c = b + 1; c < SLICES; c++) begin : g_pair
      assume property (@(posedge clk_i) !(load_like && e3_i[c].valid &&
          (e3_i[c].uop.kind != UOP_STORE) && (e3_i[c].uop.lq_id == e3_i[b].uop.lq_id)));
    end

    // Answer the check in cycle 6 for a translated access, whether it read the
    // cache or missed
    assume property (@(posedge clk_i) !check_rsp_valid_i[b] || (asked_q[b][1] &&
        (check_rsp_i[b].lq_id == checked_id_q[b][1])));
  end

  // Views of the entries for the replay bound
  part_state_e [Entries-1:0][LQ_PARTS-1:0] state;
  wait_tag_t [Entries-1:0][LQ_PARTS-1:0] tag;
  logic [Entries-1:0] entry_leaves;
  logic [Entries-1:0] entry_hit;

  for (genvar i = 0; i < Entries; i++) begin : g_view
    assign state[i] = u_lq.g_entry[i].u_entry.state_q;
    assign tag[i] = u_lq.g_entry[i].u_entry.tag_q;
    assign entry_leaves[i] = !u_lq.g_entry[i].u_entry.valid_d ||
        u_lq.g_entry[i].u_entry.halted_d || (|u_lq.g_entry[i].u_entry.result_hit);
  end

  // Watch one part from the cycle it becomes ready until its replay is granted
  entry_t watch_entry;
  logic watch_part;
  logic [LQ_IDX_W-1:0] watch_entry_q;
  logic watch_part_q;

  always_ff @(posedge clk_i) begin
    watch_entry_q <= watch_entry_i;
    watch_part_q  <= watch_part_i;
  end

  assume property (@(posedge clk_i) !started_q || ((watch_entry_i == watch_entry_q) &&
      (watch_part_i == watch_part_q)));
  assume property (@(posedge clk_i) watch_entry_i < LQ_IDX_W'(Entries));

  assign watch_entry = entry_t'(watch_entry_i);
  assign watch_part  = watch_part_i;

  logic watch_ready;
  logic watch_woken;
  logic [SLICE_W-1:0] watch_bank;
  lq_id_t watch_id;
  logic watch_granted;
  logic watch_excused;
  logic watch_start;
  logic watch_active;
  logic watch_q;
  logic [CountW-1:0] since_q;
  logic [CountW-1:0] excused_q;
  logic [CountW-1:0] since_now;
  logic [CountW-1:0] excused_now;
  logic offered_other;
  logic withheld_woken;

  assign watch_ready = u_lq.part_ready[watch_entry][watch_part];
  assign watch_woken = u_lq.part_woken[watch_entry][watch_part];
  assign watch_bank = u_lq.part_bank[watch_entry][watch_part];
  assign watch_id = u_lq.entry_id[watch_entry];

  assign watch_granted = replay_valid[watch_bank] && replay_ready_i[watch_bank] &&
      (replay_uop[watch_bank].kind == UOP_LOAD) && (replay_uop[watch_bank].lq_id == watch_id) &&
      (replay_uop[watch_bank].part == watch_part);

  // A slot counts against the bound when a higher rank, an older replay or the
  // other part of the same load takes it, or when an offer ahead of the watched part
  // is withdrawn
  assign offered_other = replay_valid[watch_bank] && !watch_granted &&
      ((replay_uop[watch_bank].lq_id == watch_id) ||
       lq_older(
      replay_uop[watch_bank].lq_id, watch_id
  ) || (replay_wake[watch_bank] && !watch_woken));
  logic   [SLICES-1:0] picked;
  logic   [SLICES-1:0] picked_woken;
  lq_id_t [SLICES-1:0] picked_id;

  for (genvar b = 0; b < SLICES; b++) begin : g_picked
    assign picked[b] = u_lq.g_replay[b].u_replay.offer_valid_q;
    assign picked_woken[b] = u_lq.g_replay[b].u_replay.offer_wake_q;
    assign picked_id[b] = u_lq.g_replay[b].u_replay.offer_source.id;
  end

  // An offer of a part ahead of the watched one that is withdrawn (its load halted) or
  // flushed leaves the port idle for the cycle
  assign withheld_woken = picked[watch_bank] && !replay_valid[watch_bank] &&
      ((picked_woken[watch_bank] && !watch_woken) || (picked_id[watch_bank] == watch_id) ||
      lq_older(
      picked_id[watch_bank], watch_id
  ));
  assign watch_excused = !replay_ready_i[watch_bank] || offered_other || withheld_woken;

  assign watch_start = !watch_q && watch_ready;
  assign watch_active = watch_q || watch_start;
  assign since_now = watch_start ? '0 : since_q;
  assign excused_now = (watch_start ? '0 : excused_q) + CountW'(watch_excused && (excused_q != '1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q   <= 1'b0;
      since_q   <= '0;
      excused_q <= '0;
    end else begin
      watch_q   <= watch_active && !watch_granted && !entry_leaves[watch_entry];
      since_q   <= (since_now == '1) ? since_now : since_now + CountW'(1);
      excused_q <= excused_now;
    end
  end

  // Event of a waiting part, which must make it ready in the next cycle
  logic [SLICES-1:0] fill_match;
  logic watch_event;
  logic watch_event_q;

  for (genvar k = 0; k < SLICES; k++) begin : g_fill
    assign fill_match[k] = wake_valid_i[k] && !wake_i[k].error &&
        (wake_i[k].mshr_id == tag[watch_entry][watch_part][MSHR_ID_W-1:0]);
  end

  always_comb begin
    unique case (state[watch_entry][watch_part])
      PART_WAIT_FILL: watch_event = |fill_match;
      PART_WAIT_MSHR: watch_event = mshr_freed_i;
      PART_WAIT_WALK:
      watch_event = walk_done_valid_i && !walk_done_fault_i && !walk_done_access_i &&
          (walk_done_id_i == tag[watch_entry][watch_part][WALK_ID_W-1:0]);
      PART_WAIT_STORE: watch_event = sq_older(tag[watch_entry][watch_part], visible_sq_id_i);
      default: watch_event = 1'b0;
    endcase
    watch_event = watch_event && u_lq.entry_valid[watch_entry] && !u_lq.entry_halted[watch_entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_event_q <= 1'b0;
    end else begin
      watch_event_q <= watch_event && !entry_leaves[watch_entry];
    end
  end

  // Properties
`ifdef FORMAL
`ifdef CHECK_COMPLETE
  // Complete a load only when every part read the cache and passed its check
  for (genvar k = 0; k < SLICES; k++) begin : g_complete
    entry_t entry;

    assign entry = entry_t'(complete[k].rob_id[LQ_IDX_W-1:0]);

    p_complete_checked :
    assert property (@(posedge clk_i) !rst_ni || !complete[k].valid || complete[k].exception ||
        (live_q[entry] && passed_now[entry][0] && (!split_q[entry] || passed_now[entry][1])));

    p_complete_once :
    assert property (@(posedge clk_i) !rst_ni || !complete[k].valid || !completed_q[entry]);
  end

  // Never hand out an entry in use
  p_allocate_free :
  assert property (@(posedge clk_i) !rst_ni || ((allocate & live_q & ~removed) == '0));
`endif

`ifdef CHECK_FLUSH
  // Keep every entry older than the flush
  for (genvar i = 0; i < Entries; i++) begin : g_flush
    p_flush_keeps_older :
    assert property (@(posedge clk_i) !rst_ni || !live_q[i] || removed[i] ||
        u_lq.g_entry[i].u_entry.valid_d);
  end
`endif

`ifdef CHECK_COVER
  // Reach a checked split completion, a grant after a slot taken ahead and a
  // failed check of an access that missed the cache, one task each
  logic [SLICES-1:0] split_done;

  for (genvar k = 0; k < SLICES; k++) begin : g_split_done
    assign split_done[k] = complete[k].valid && !complete[k].exception &&
        split_q[entry_t'(complete[k].rob_id[LQ_IDX_W-1:0])];
  end

`ifdef COVER_SPLIT
  // Reach the split completion along one load. No flush, retirement, miss answer, wake-up,
  // walk end or freed MSHR comes, and dispatch uses slot 0 only, which the contracts allow
  // and which leaves the solver fewer choices in each of the cycles that the return needs.
  assume property (@(posedge clk_i) !flush_valid_i && (commit_loads_i == '0));
  assume property (@(posedge clk_i) (miss_rsp_valid_i == '0) && (wake_valid_i == '0));
  assume property (@(posedge clk_i) !mshr_freed_i && !walk_done_valid_i);
  for (genvar k = 1; k < DISPATCH_WIDTH; k++) begin : g_one_slot
    assume property (@(posedge clk_i) !dispatch_i.slot[k].valid);
  end

  c_split_complete :
  cover property (@(posedge clk_i) rst_ni && (split_done != '0));
`endif

`ifdef COVER_GRANT
  c_late_grant :
  cover property (@(posedge clk_i) rst_ni && watch_q && watch_granted && (excused_q != '0));
`endif

`ifdef COVER_MISS
  logic [SLICES-1:0] miss_failed;

  for (genvar b = 0; b < SLICES; b++) begin : g_miss_failed
    assign miss_failed[b] = u_lq.check_fail_valid[b] && u_lq.g_check[b].u_check.miss_live;
  end

  c_miss_fail :
  cover property (@(posedge clk_i) rst_ni && (miss_failed != '0));
`endif
`endif

`ifdef CHECK_BOUND
  // Helpers for the induction: the core model agrees with the LQ's own pointers and entries
  h_pointers :
  assert property (@(posedge clk_i) !rst_ni || ((head_q == u_lq.u_alloc.head_q) &&
      (tail_q == u_lq.u_alloc.tail_q[0])));

  logic [LQ_IDX_W:0] occupancy;

  assign occupancy = position(tail_q, head_q);

  h_occupancy :
  assert property (@(posedge clk_i) !rst_ni || (occupancy <= (LQ_IDX_W + 1)'(Entries)));

  // Keep both pointers inside the queue and the held tail window in step
  h_range :
  assert property (@(posedge clk_i) !rst_ni || ((head_q[LQ_IDX_W-1:0] < LQ_IDX_W'(Entries)) &&
      (tail_q[LQ_IDX_W-1:0] < LQ_IDX_W'(Entries))));

  for (genvar j = 1; j < DISPATCH_WIDTH; j++) begin : g_window
    h_window :
    assert property (@(posedge clk_i) !rst_ni || (u_lq.u_alloc.tail_q[j] == id_add(tail_q, 3'(j))));
  end

  // Dispatch ready only with room for a full dispatch group
  h_ready :
  assert property (@(posedge clk_i) !rst_ni || !u_lq.u_alloc.ready_q ||
      (occupancy <= (LQ_IDX_W + 1)'(Entries - DISPATCH_WIDTH)));

  // Count no more excused slots than cycles since the watched part became ready
  h_counts :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || (excused_q <= since_q));

  // Hold at most one offer a bank, named and described as the pick that loaded it
  for (genvar b = 0; b < SLICES; b++) begin : g_offer
    logic [Entries-1:0] entry;
    logic return_offer;
    csl_uop_t uop;

    assign entry = u_lq.g_replay[b].u_replay.offer_entry_q;
    assign return_offer = u_lq.g_replay[b].u_replay.offer_return_q;
    assign uop = u_lq.g_replay[b].u_replay.uop_o;

    h_offer_one :
    assert property (@(posedge clk_i) !rst_ni || (((entry & (entry - Entries'(1))) == '0) &&
        (picked[b] == (entry != '0)) && (!picked_woken[b] || picked[b]) &&
        !(return_offer && u_lq.g_replay[b].u_replay.offer_part_q)));

    h_offer_uop :
    assert property (@(posedge clk_i) !rst_ni || !picked[b] || ((uop.lq_id == picked_id[b]) &&
        (uop.part == u_lq.g_replay[b].u_replay.offer_part_q) &&
        (uop.kind == (return_offer ? UOP_RETURN : UOP_LOAD))));

    for (genvar i = 0; i < Entries; i++) begin : g_named
      logic part;

      assign part = u_lq.g_replay[b].u_replay.offer_part_q;

      h_offer_id :
      assert property (@(posedge clk_i) !rst_ni || !entry[i] || (picked_id[b] == u_lq.entry_id[i]));

      // Keep the wake-up rank of an offer while its part stays ready
      h_offer_woken :
      assert property (@(posedge clk_i) !rst_ni || !entry[i] || return_offer ||
          !u_lq.part_ready[i][part] || (picked_woken[b] == u_lq.part_woken[i][part]));
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_helper
    entry_t rank;

    assign rank = entry_t'(i) - entry_t'(head_q[LQ_IDX_W-1:0]);

    h_ranked :
    assert property (@(posedge clk_i) !rst_ni || ((live_q[i] == ((LQ_IDX_W + 1)'(rank) < occupancy)) &&
        (!live_q[i] || (id_q[i] == id_add(
        head_q, 3'(rank)
    )))));

    h_age :
    assert property (@(posedge clk_i) !rst_ni || (u_lq.u_alloc.age_q[i] == LQ_IDX_W'(rank)));

    h_from_head :
    assert property (@(posedge clk_i) !rst_ni || (u_lq.u_alloc.from_head_q[i] ==
        (LQ_IDX_W'(i) >= head_q[LQ_IDX_W-1:0])));

    h_live :
    assert property (@(posedge clk_i) !rst_ni || ((live_q[i] == u_lq.entry_valid[i]) &&
        (!live_q[i] || (id_q[i] == u_lq.entry_id[i]))));
  end
`endif

`ifdef CHECK_REPLAY
  // Make a waiting part ready in the cycle after its event
  p_event_ready :
  assert property (@(posedge clk_i) !rst_ni || !watch_event_q || watch_ready);

  // Keep a ready part ready until its grant
  p_ready_held :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || watch_ready);

  // Grant a ready part within the slack plus the slots taken ahead of it
  p_replay_bound :
  assert property (@(posedge clk_i) !rst_ni || !watch_active || watch_granted ||
      (SumW'(since_now) + SumW'(1) <= SumW'(ReplaySlack) + SumW'(excused_now)));
`endif
`else
  for (genvar k = 0; k < SLICES; k++) begin : g_complete
    entry_t entry;

    assign entry = entry_t'(complete[k].rob_id[LQ_IDX_W-1:0]);

    p_complete_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete[k].valid && !complete[k].exception |->
      live_q[entry] && passed_now[entry][0] && (!split_q[entry] || passed_now[entry][1]));

    p_complete_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete[k].valid |-> !completed_q[entry]);
  end

  p_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (allocate & live_q & ~removed) == '0);

  for (genvar i = 0; i < Entries; i++) begin : g_flush
    p_flush_keeps_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[i] && !removed[i] |-> u_lq.g_entry[i].u_entry.valid_d);
  end

  p_event_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_event_q |-> watch_ready);

  p_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_q |-> watch_ready);

  p_replay_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_active && !watch_granted |-> SumW'(since_now) + SumW'(1) <= SumW'(ReplaySlack) +
      SumW'(excused_now));
`endif

endmodule
