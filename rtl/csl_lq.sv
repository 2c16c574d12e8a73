// Cassiar-LSU load queue

module csl_lq
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    // A woken part has at most 2 * lq_entries - 1 older parts of its bank
    // ahead of it in the picker, and one younger part can be granted from the
    // offer register in the cycle in which it is picked. The bank grants an
    // offered LQ replay within four lost slots plus those taken by fills,
    // woken loads, probes and forced write-buffer updates, and the bound
    // allows 8 cycles a grant, which also covers an older offer that is
    // withdrawn when its load halts. The rest covers the pick stage, the
    // pipeline from grant to check result (6 cycles) and the completion
    // slot, which serves lq_entries / 4 entries through a pick register.
    parameter int unsigned ReplayBound = (2 * Cfg.lq_entries + 1) * 8 + 7 + Cfg.lq_entries / 4 + 4
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    output logic                               dispatch_ready_o,
    output lq_id_t        [DISPATCH_WIDTH-1:0] dispatch_lq_id_o,

    // Slice results and STB2 checks
    input  csl_e3_t        [SLICES-1:0] e3_i,
    input  csl_e4_t        [SLICES-1:0] e4_i,
    input  logic                        ssbd_i,
    input  logic           [SLICES-1:0] release_valid_i,
    input  logic           [SLICES-1:0] release_i,
    output logic           [SLICES-1:0] load_ok_o,
    input  logic           [SLICES-1:0] check_rsp_valid_i,
    input  csl_check_rsp_t [SLICES-1:0] check_rsp_i,

    // Misses, walks and stores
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

    // Probes and ordering mode
    input logic   probe_valid_i,
    input line_t  probe_line_i,
    input logic   tso_i,
    input logic   hold_valid_i,
    input lq_id_t hold_lq_id_i,

    // Replay
    output logic     [SLICES-1:0] replay_valid_o,
    output csl_uop_t [SLICES-1:0] replay_uop_o,
    output logic     [SLICES-1:0] replay_wake_o,
    input  logic     [SLICES-1:0] replay_ready_i,

    // Completion and recovery
    output csl_complete_slot_t [SLICES-1:0] complete_o,
    output logic                            redispatch_valid_o,
    input  logic                            redispatch_ready_i,
    output csl_redispatch_t                 redispatch_o,
    input  logic               [       2:0] commit_loads_i,
    input  logic                            flush_valid_i,
    input  csl_flush_t                      flush_i,

    // Ordering violations found by stores
    output logic   [SLICES-1:0] order_valid_o,
    output lq_id_t [SLICES-1:0] order_lq_id_o,
    output sq_id_t [SLICES-1:0] order_sq_id_o,

    // Events
    output logic ev_order_violation_o,
    output logic ev_redispatch_o,

    // Bank map in force, and replays held by a bank fence
    input csl_bank_map_e bank_map_i,
    // Only the replay bound assertion samples the hold
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          replay_hold_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Entries = Cfg.lq_entries;
  localparam int unsigned Parts = LQ_PARTS;
  localparam int unsigned TagW = LQ_TAG_W;

  typedef logic [LQ_IDX_W-1:0] lq_idx_t;

  function automatic logic [3:0] size_bytes(mem_size_e size);
    return 4'd1 << size;
  endfunction

  function automatic logic [3:0] count_ones(byte_mask_t mask);
    logic [3:0] ones;
    ones = '0;
    for (int j = 0; j < GRANULE_BYTES; j++) begin
      ones = ones + 4'(mask[j]);
    end
    return ones;
  endfunction

  function automatic logic flushes(lq_id_t id, logic valid, lq_id_t flush_lq_id);
    return valid && !lq_entry_older(id, flush_lq_id);
  endfunction

  function automatic logic [Entries-1:0] entry_select(lq_idx_t index);
    logic [Entries-1:0] select;
    for (int i = 0; i < Entries; i++) begin
      select[i] = index == LQ_IDX_W'(i);
    end
    return select;
  endfunction

  logic [Entries-1:0] from_head;
  logic [Entries-1:0] head_onehot;

  // Entry state seen by the submodules
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0] entry_wrap;
  logic [Entries-1:0] entry_completed;
  logic [Entries-1:0] entry_busy;
  logic [Entries-1:0] entry_halted;
  logic [Entries-1:0] entry_faulted;
  logic [Entries-1:0][Parts-1:0] part_ready;
  logic [Entries-1:0][Parts-1:0] part_woken;
  logic [Entries-1:0][Parts-1:0] part_done;
  logic [Entries-1:0][Parts-1:0] part_checking;
  logic [Entries-1:0][Parts-1:0][SLICE_W-1:0] part_bank;
  logic [Entries-1:0][Parts-1:0] performed;
  logic [Entries-1:0][Parts-1:0] snoop_performed;
  logic [Entries-1:0][Parts-1:0][PA_W-1:3] part_granule;
  logic [Entries-1:0][Parts-1:0][GRANULE_BYTES-1:0] part_mask;
  logic [Entries-1:0] return_ready;
  logic [Entries-1:0] completion_pending;
  csl_complete_slot_t [Entries-1:0] completion_info;
  lq_id_t [Entries-1:0] entry_id;
  logic [Entries-1:0] cause_eligible;
  csl_redispatch_t [Entries-1:0] redispatch_info;
  va_t [Entries-1:0] entry_addr;
  carry_t [Entries-1:0] entry_carry;
  mem_size_e [Entries-1:0] entry_size;
  logic [Entries-1:0] entry_unsigned;
  sq_id_t [Entries-1:0] entry_sq_id;
  logic [Entries-1:0] entry_skip_stb1;
  logic [Entries-1:0] entry_split;
  granule_data_t [Entries-1:0] entry_value;

  // Dispatch
  logic [DISPATCH_WIDTH-1:0] slot_alloc;
  lq_id_t [DISPATCH_WIDTH-1:0] slot_id;
  logic dispatch_fire;

  // Retire and flush
  lq_id_t [COMMIT_LOADS-1:0] retire_id;
  logic [Entries-1:0] flushed;

  // Slice results in cycle 4
  logic [SLICES-1:0] e3_valid_q;
  csl_e3_t [SLICES-1:0] e3_q;
  logic [SLICES-1:0][Entries-1:0] e3_select_q;
  logic [SLICES-1:0] walk_seen_q;
  logic [SLICES-1:0] walk_fault_q;
  logic [SLICES-1:0] walk_access_q;
  lq_result_t [SLICES-1:0] result;
  logic [SLICES-1:0] store_valid;
  csl_store_search_t [SLICES-1:0] store_search;
  logic [SLICES-1:0] perform_valid;
  csl_check_req_t [SLICES-1:0] perform;

  // Check results in cycle 6
  logic [SLICES-1:0] expect_check;
  lq_check_t [SLICES-1:0] check;
  rob_id_t [Entries-1:0] entry_rob_id;
  logic [SLICES-1:0] fast_armed;
  logic [SLICES-1:0] fast_valid;
  csl_complete_slot_t [SLICES-1:0] fast_info;
  lq_id_t [SLICES-1:0] fast_lq_id;
  logic [Entries-1:0] fast_sent;
  logic [SLICES-1:0] check_fail_valid;
  csl_redispatch_t [SLICES-1:0] check_fail;

  // Replay grants
  logic [SLICES-1:0] grant_fire;
  logic [SLICES-1:0][Entries-1:0] grant;
  logic [SLICES-1:0] grant_part;
  logic [SLICES-1:0] grant_return;
  lq_replay_source_t [Entries-1:0] replay_source;

  // Ordering, completion and redispatch
  logic [Entries-1:0] violation;
  logic [Entries-1:0] squash;
  logic [Entries-1:0] retiring;
  logic any_violation;
  logic [Entries-1:0] completion_sent;
  logic redispatch_take;
  logic [Entries-1:0] redispatch_grant;
  lq_id_t redispatch_take_id;
  logic redispatch_void;
  logic last_sent_valid_q;
  logic last_sent_live;
  lq_id_t last_sent_q;
  logic ev_order_violation_q;

  // Replay banks
  csl_bank_map_e bank_map_q;
  logic map_changed;

  // Allocate, retire and flush
  csl_lq_alloc #(
      .Entries(Entries)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_i      (dispatch_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_fire_o (dispatch_fire),
      .slot_alloc_o    (slot_alloc),
      .slot_id_o       (slot_id),
      .commit_loads_i  (commit_loads_i),
      .flush_valid_i   (flush_valid_i),
      .flush_lq_id_i   (flush_i.lq_id),
      .from_head_o     (from_head),
      .head_onehot_o   (head_onehot),
      .retire_id_o     (retire_id),
      .retiring_o      (retiring),
      .flushed_o       (flushed),
      .valid_i         (entry_valid)
  );

  assign dispatch_lq_id_o = slot_id;

  // Register the slice results of E3
  for (genvar b = 0; b < SLICES; b++) begin : g_slice
    logic kill;
    logic walk_hit;

    assign kill = flush_valid_i && ((e3_i[b].uop.kind == UOP_STORE) ? !sq_entry_older(
        e3_i[b].uop.sq_id, flush_i.sq_id
    ) : !lq_entry_older(
        e3_i[b].uop.lq_id, flush_i.lq_id
    ));
    assign walk_hit = walk_done_valid_i && (walk_done_id_i == e3_i[b].tlb.walk_id);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e3_valid_q[b] <= 1'b0;
      end else begin
        e3_valid_q[b] <= e3_i[b].valid && !kill;
      end
    end

    // Decode the LQ entry ahead of the register, so that the entries match a
    // result without an index compare
    always_ff @(posedge clk_i) begin
      e3_q[b] <= e3_i[b];
      e3_select_q[b] <= entry_select(e3_i[b].uop.lq_id[LQ_IDX_W-1:0]);
      walk_seen_q[b] <= walk_hit;
      walk_fault_q[b] <= walk_done_fault_i;
      walk_access_q[b] <= walk_done_access_i;
    end
  end

  // Resolve each slice result in cycle 4
  for (genvar b = 0; b < SLICES; b++) begin : g_result
    // The way and the copy of the valid bit are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    csl_e3_t           e3;
    /* verilator lint_on UNUSEDSIGNAL */
    lq_idx_t           index;
    logic              present;
    logic              live;
    logic              flushed_now;
    logic              is_load;
    logic              is_return;
    logic              fault;
    logic              walk_woken;
    logic              walk_fault;
    logic              walk_access;
    logic        [3:0] first_bytes;
    logic        [2:0] offset;
    logic              translated;
    logic              load_hit;
    carry_t            carry;
    va_granule_t       first;

    assign e3 = e3_q[b];
    assign index = e3.uop.lq_id[LQ_IDX_W-1:0];

    // Read the named entry for the release, the check and the ordering search
    assign present = e3_valid_q[b] && (index < LQ_IDX_W'(Entries)) && entry_valid[index] &&
        (entry_wrap[index] == e3.uop.lq_id[LQ_ID_W-1]);
    assign live = present && !entry_halted[index];
    assign flushed_now = flushes(e3.uop.lq_id, flush_valid_i, flush_i.lq_id);
    assign is_load = e3.uop.kind == UOP_LOAD;
    assign is_return = e3.uop.kind == UOP_RETURN;
    assign fault = e3.tlb.fault || e3.uop.agu_fault;

    // A walk that ends in cycle 3 or 4 has woken the part
    assign walk_woken = walk_seen_q[b] || (walk_done_valid_i && (walk_done_id_i == e3.tlb.walk_id));
    assign walk_fault = walk_seen_q[b] ? walk_fault_q[b] : walk_done_fault_i;
    assign walk_access = walk_seen_q[b] ? walk_access_q[b] : walk_done_access_i;

    assign translated = e3.tlb.hit && !fault;
    assign load_hit = translated && e3.hit;

    // Find the first part's granule from the second part's without an adder
    assign carry = carry_of(e3.uop.part ? e3.uop.va : ~e3.uop.va);
    assign first = carry_flip(e3.uop.va[XLEN-1:3], carry);

    // Place the part bytes in load order
    assign first_bytes = size_bytes(e3.uop.size) - count_ones(e3.uop.mask);
    assign offset = e3.uop.part ? 3'(4'd8 - first_bytes) : e3.uop.va[2:0];

    // Each entry matches the result itself. An entry that the flush of this
    // cycle removes may take it, because allocation sets its state again. This
    // keeps the flush off the entry state.
    always_comb begin
      result[b] = '0;
      result[b].valid = e3_valid_q[b] && (is_load || is_return);
      result[b].wrap = e3.uop.lq_id[LQ_ID_W-1];
      result[b].is_return = is_return;
      result[b].part = e3.uop.part;
      result[b].split = e3.uop.split;
      result[b].sq_id = e3.uop.sq_id;
      result[b].skip_stb1 = e3.uop.skip_stb1;
      result[b].granule = e3.tlb.pa[PA_W-1:3];
      result[b].carry = carry;
      result[b].mask = e3.uop.mask;
      result[b].addr = e3.uop.part ? {first, offset} : e3.uop.va;
      result[b].state = PART_DONE;

      if (is_return) begin
        result[b].complete = 1'b1;
      end else if (fault) begin
        // Park a faulted part idle, so that it never shows as performed
        result[b].state = PART_IDLE;
        result[b].exception = 1'b1;
        result[b].cause = e3.tlb.fault ? e3.tlb.cause : CauseLoadPage;
      end else if (!e3.tlb.hit) begin
        if (!walk_woken) begin
          result[b].state = PART_WAIT_WALK;
          result[b].tag   = TagW'(e3.tlb.walk_id);
        end else if (walk_fault || walk_access) begin
          result[b].state = PART_IDLE;
          result[b].exception = 1'b1;
          result[b].cause = walk_access ? CauseLoadAccess : CauseLoadPage;
        end else begin
          result[b].state = PART_READY;
        end
      end else if (!e3.hit) begin
        result[b].state = PART_READY;
        if (miss_rsp_valid_i[b]) begin
          unique case (miss_rsp_i[b].status)
            MISS_ALLOCATED, MISS_MERGED: begin
              result[b].state = PART_WAIT_FILL;
              result[b].tag   = TagW'(miss_rsp_i[b].mshr_id);
            end
            MISS_FULL: begin
              if (!mshr_freed_i) begin
                result[b].state = PART_WAIT_MSHR;
              end
            end
            default: ;
          endcase
        end
      end else begin
        // Wait for the STB2 check in cycle 6
        result[b].state = PART_CHECK;
        if (e3.uop.split) begin
          result[b].data_enable = e3.uop.part ? (8'hff << first_bytes) : (8'hff >> offset);
          result[b].data = e3.uop.part ? (e4_i[b].raw << (8 * first_bytes)) :
              (e4_i[b].raw >> (8 * offset));
        end
      end
    end

    // Release load data when the first check stage allows it
    assign load_ok_o[b] = present && !flushed_now && ((is_load && !e3.uop.split && load_hit &&
        release_valid_i[b] && release_i[b]) || is_return);
    assign expect_check[b] = live && !flushed_now && is_load && translated;

    // Offer parts that perform now to the ordering search
    assign perform_valid[b] = live && !flushed_now && is_load && load_hit;
    assign perform[b].lq_id = e3.uop.lq_id;
    assign perform[b].sq_id = e3.uop.sq_id;
    assign perform[b].granule = e3.tlb.pa[PA_W-1:3];
    assign perform[b].mask = e3.uop.mask;

    // Search with translated stores one cycle after E3
    assign store_valid[b] = e3_valid_q[b] && (e3.uop.kind == UOP_STORE) && e3.tlb.hit && !fault;
    assign store_search[b].sq_id = e3.uop.sq_id;
    assign store_search[b].lq_id = e3.uop.lq_id;
    assign store_search[b].granule = e3.tlb.pa[PA_W-1:3];
    assign store_search[b].mask = e3.uop.mask;
  end

  // Entries
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic [SLICES-1:0] entry_grant;
    logic [SLICES-1:0] entry_result;

    for (genvar b = 0; b < SLICES; b++) begin : g_grant
      assign entry_grant[b]  = grant_fire[b] && grant[b][i];
      assign entry_result[b] = e3_select_q[b][i];
    end

    csl_lq_entry #(
        .Cfg  (Cfg),
        .Index(i)
    ) u_entry (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .dispatch_fire_i     (dispatch_fire),
        .dispatch_i          (dispatch_i),
        .slot_alloc_i        (slot_alloc),
        .slot_id_i           (slot_id),
        .commit_loads_i      (commit_loads_i),
        .retire_id_i         (retire_id),
        .flushed_i           (flushed[i]),
        .wake_valid_i        (wake_valid_i),
        .wake_i              (wake_i),
        .mshr_freed_i        (mshr_freed_i),
        .walk_done_valid_i   (walk_done_valid_i),
        .walk_done_id_i      (walk_done_id_i),
        .walk_done_fault_i   (walk_done_fault_i),
        .walk_done_access_i  (walk_done_access_i),
        .visible_sq_id_i     (visible_sq_id_i),
        .grant_i             (entry_grant),
        .grant_part_i        (grant_part),
        .grant_return_i      (grant_return),
        .result_i            (result),
        .result_select_i     (entry_result),
        .check_i             (check),
        .fast_sent_i         (fast_sent[i]),
        .order_i             (violation[i]),
        .squash_i            (squash[i]),
        .take_i              (redispatch_grant[i]),
        .completion_sent_i   (completion_sent[i]),
        .last_sent_valid_i   (last_sent_live),
        .last_sent_i         (last_sent_q),
        .valid_o             (entry_valid[i]),
        .id_o                (entry_id[i]),
        .halted_o            (entry_halted[i]),
        .faulted_o           (entry_faulted[i]),
        .completed_o         (entry_completed[i]),
        .busy_o              (entry_busy[i]),
        .ready_o             (part_ready[i]),
        .woken_o             (part_woken[i]),
        .done_o              (part_done[i]),
        .checking_o          (part_checking[i]),
        .bank_o              (part_bank[i]),
        .performed_o         (performed[i]),
        .granule_o           (part_granule[i]),
        .mask_o              (part_mask[i]),
        .return_ready_o      (return_ready[i]),
        .completion_pending_o(completion_pending[i]),
        .completion_o        (completion_info[i]),
        .cause_eligible_o    (cause_eligible[i]),
        .redispatch_o        (redispatch_info[i]),
        .addr_o              (entry_addr[i]),
        .carry_o             (entry_carry[i]),
        .size_o              (entry_size[i]),
        .unsigned_o          (entry_unsigned[i]),
        .sq_id_o             (entry_sq_id[i]),
        .skip_stb1_o         (entry_skip_stb1[i]),
        .split_o             (entry_split[i]),
        .value_o             (entry_value[i]),
        .bank_map_i          (bank_map_i)
    );

    assign entry_wrap[i]   = entry_id[i][LQ_ID_W-1];
    assign entry_rob_id[i] = completion_info[i].rob_id;
  end

  // Follow each checked part to its result in cycle 6
  for (genvar b = 0; b < SLICES; b++) begin : g_check
    csl_lq_check #(
        .Entries(Entries)
    ) u_check (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .expect_i         (expect_check[b]),
        .hit_i            (e3_q[b].hit),
        .lq_id_i          (e3_q[b].uop.lq_id),
        .sq_id_i          (e3_q[b].uop.sq_id),
        .part_i           (e3_q[b].uop.part),
        .split_i          (e3_q[b].uop.split),
        .flush_valid_i    (flush_valid_i),
        .flush_lq_id_i    (flush_i.lq_id),
        .check_rsp_valid_i(check_rsp_valid_i[b]),
        .check_rsp_i      (check_rsp_i[b]),
        .visible_sq_id_i  (visible_sq_id_i),
        .valid_i          (entry_valid),
        .wrap_i           (entry_wrap),
        .halted_i         (entry_halted),
        .checking_i       (part_checking),
        .rob_id_i         (entry_rob_id),
        .check_o          (check[b]),
        .fast_armed_o     (fast_armed[b]),
        .fast_valid_o     (fast_valid[b]),
        .fast_o           (fast_info[b]),
        .fast_lq_id_o     (fast_lq_id[b]),
        .fail_valid_o     (check_fail_valid[b]),
        .fail_o           (check_fail[b])
    );
  end

  always_comb begin
    fast_sent = '0;
    for (int b = 0; b < SLICES; b++) begin
      if (fast_valid[b]) fast_sent[fast_lq_id[b][LQ_IDX_W-1:0]] = 1'b1;
    end
  end

  // Replay pickers, one offer register a bank
  for (genvar i = 0; i < Entries; i++) begin : g_source
    assign replay_source[i].id = entry_id[i];
    assign replay_source[i].addr = entry_addr[i];
    assign replay_source[i].carry = entry_carry[i];
    assign replay_source[i].size = entry_size[i];
    assign replay_source[i].is_unsigned = entry_unsigned[i];
    assign replay_source[i].sq_id = entry_sq_id[i];
    assign replay_source[i].skip_stb1 = entry_skip_stb1[i];
    assign replay_source[i].split = entry_split[i];
    assign replay_source[i].mask = part_mask[i];
    assign replay_source[i].value = entry_value[i];
  end

  // The entries register their replay banks from the map input, so the banks
  // follow the map a cycle late, and the offers of the cycle after a change
  // were picked under the old map and are hidden. The map changes only at the
  // end of a fence, while the offers are hidden anyway, so this costs one
  // replay cycle a fence and keeps the map off the pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_map_q <= MAP_FULL;
    end else begin
      bank_map_q <= bank_map_i;
    end
  end

  assign map_changed = bank_map_i != bank_map_q;

  for (genvar b = 0; b < SLICES; b++) begin : g_replay
    csl_lq_replay #(
        .Cfg (Cfg),
        .Bank(b)
    ) u_replay (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .from_head_i(from_head),
        .ready_i    (part_ready),
        .woken_i    (part_woken),
        .bank_i     (part_bank),
        .return_i   (return_ready),
        .source_i   (replay_source),
        .bank_map_i (bank_map_q),
        .hide_i     (map_changed),
        .valid_o    (replay_valid_o[b]),
        .uop_o      (replay_uop_o[b]),
        .wake_o     (replay_wake_o[b]),
        .taken_i    (replay_ready_i[b]),
        .grant_o    (grant[b]),
        .part_o     (grant_part[b]),
        .return_o   (grant_return[b])
    );

    assign grant_fire[b] = replay_valid_o[b] && replay_ready_i[b];
  end

  // Store ordering search
  csl_lq_order #(
      .Entries(Entries)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .store_valid_i(store_valid),
      .store_i      (store_search),
      .wrap_i       (entry_wrap),
      .performed_i  (performed),
      .granule_i    (part_granule),
      .mask_i       (part_mask),
      .load_valid_i (perform_valid),
      .load_i       (perform),
      .flush_valid_i(flush_valid_i),
      .flush_lq_id_i(flush_i.lq_id),
      .violation_o  (violation),
      .any_o        (any_violation),
      .found_o      (order_valid_o),
      .found_lq_id_o(order_lq_id_o),
      .found_sq_id_o(order_sq_id_o)
  );

  // Probe search. A load with a faulted part returns no value, so it is no
  // candidate, also while the fault of its second part is held.
  for (genvar i = 0; i < Entries; i++) begin : g_snoop_performed
    assign snoop_performed[i] = entry_faulted[i] ? '0 : performed[i];
  end

  csl_lq_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .probe_valid_i  (probe_valid_i),
      .probe_line_i   (probe_line_i),
      .tso_i          (tso_i),
      .hold_valid_i   (hold_valid_i),
      .hold_lq_id_i   (hold_lq_id_i),
      .dispatch_fire_i(dispatch_fire),
      .dispatch_i     (dispatch_i),
      .slot_alloc_i   (slot_alloc),
      .slot_id_i      (slot_id),
      .result_i       (result),
      .result_select_i(e3_select_q),
      .e3_i           (e3_q),
      .from_head_i    (from_head),
      .valid_i        (entry_valid),
      .id_i           (entry_id),
      .halted_i       (entry_halted),
      .faulted_i      (entry_faulted),
      .done_i         (part_done),
      .performed_i    (snoop_performed),
      .granule_i      (part_granule),
      .flushed_i      (flushed),
      .retire_i       (retiring),
      .squash_o       (squash)
  );

  // Completion
  csl_lq_complete #(
      .Entries(Entries)
  ) u_complete (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fast_armed_i(fast_armed),
      .fast_valid_i(fast_valid),
      .fast_i      (fast_info),
      .pending_i   (completion_pending),
      .info_i      (completion_info),
      .flushed_i   (flushed),
      .complete_o  (complete_o),
      .sent_o      (completion_sent)
  );

  // Redispatch, never for a load that retires in this cycle
  csl_lq_redispatch #(
      .Entries(Entries)
  ) u_redispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cause_i          (cause_eligible),
      .info_i           (redispatch_info),
      .fail_valid_i     (check_fail_valid),
      .fail_i           (check_fail),
      .from_head_i      (from_head),
      .head_onehot_i    (head_onehot),
      .commit_loads_i   (commit_loads_i),
      .flush_valid_i    (flush_valid_i),
      .flush_lq_id_i    (flush_i.lq_id),
      .last_sent_valid_i(last_sent_live),
      .last_sent_i      (last_sent_q),
      .valid_o          (redispatch_valid_o),
      .ready_i          (redispatch_ready_i),
      .redispatch_o     (redispatch_o),
      .void_o           (redispatch_void),
      .take_o           (redispatch_take),
      .take_grant_o     (redispatch_grant),
      .take_id_o        (redispatch_take_id)
  );

  // Track the last request until its flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sent_valid_q <= 1'b0;
      last_sent_q <= '0;
      ev_order_violation_q <= 1'b0;
    end else begin
      if (redispatch_take) begin
        last_sent_valid_q <= 1'b1;
        last_sent_q <= redispatch_take_id;
      end else if (redispatch_void || flushes(last_sent_q, flush_valid_i, flush_i.lq_id)) begin
        last_sent_valid_q <= 1'b0;
      end
      ev_order_violation_q <= any_violation;
    end
  end

  // A request voided by the flush of its take cycle drops its filter at once
  assign last_sent_live = last_sent_valid_q && !redispatch_void;

  assign ev_order_violation_o = ev_order_violation_q;
  assign ev_redispatch_o = redispatch_valid_o && redispatch_ready_i;

  // Assertions

`ifndef SYNTHESIS
  logic [Entries-1:0][$clog2(ReplayBound+2)-1:0] busy_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        busy_cycles_q[i] <= !entry_busy[i] ? '0 :
            (replay_hold_i || map_changed) ? busy_cycles_q[i] : busy_cycles_q[i] + 1'b1;
      end
    end
  end

  // The flush vector agrees with the identifiers of the live entries
  for (genvar i = 0; i < Entries; i++) begin : g_flush_check
    a_flushed_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid[i] |-> flushed[i] == flushes(
        entry_id[i], flush_valid_i, flush_i.lq_id
    ));
  end

  // Slice results and the entries that take them
  for (genvar b = 0; b < SLICES; b++) begin : g_result_check
    logic [Entries-1:0] named;
    logic [Entries-1:0] taken;

    assign named = entry_select(e3_q[b].uop.lq_id[LQ_IDX_W-1:0]);

    for (genvar i = 0; i < Entries; i++) begin : g_taken
      assign taken[i] = g_entry[i].u_entry.result_hit[b];
    end

    // The one-hot entry and the E3 record come from the same input
    a_select_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e3_valid_q[b] |-> e3_select_q[b] == named);

    // Only the named entry takes a result, and only while it is live
    a_result_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        taken == ({Entries{result[b].valid && g_result[b].live}} & named));
  end

  // Retire only completed entries
  for (genvar j = 0; j < COMMIT_LOADS; j++) begin : g_retire_check
    a_retire_completed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (3'(j) < commit_loads_i) |->
        entry_valid[retire_id[j][LQ_IDX_W-1:0]] && entry_completed[retire_id[j][LQ_IDX_W-1:0]]);
  end

  // One offer a bank, never the same part on two banks
  for (genvar b = 0; b < SLICES; b++) begin : g_replay_check
    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[b]));

    a_offer_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        replay_valid_o[b] |-> |(grant[b] & entry_valid));

    for (genvar c = b + 1; c < SLICES; c++) begin : g_pair
      a_distinct_offer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          replay_valid_o[b] && replay_valid_o[c] |->
          (grant[b] != grant[c]) || (grant_part[b] != grant_part[c]));
    end
  end

  // Redispatch stability
  a_redispatch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redispatch_valid_o && !redispatch_ready_i && !flushes(
      redispatch_o.lq_id, flush_valid_i, flush_i.lq_id
  ) |=> redispatch_valid_o && $stable(
      redispatch_o
  ));

  // Name only loads that have not retired
  a_redispatch_unretired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redispatch_valid_o |-> entry_valid[redispatch_o.lq_id[LQ_IDX_W-1:0]] &&
      (entry_id[redispatch_o.lq_id[LQ_IDX_W-1:0]] == redispatch_o.lq_id));

  // No completion before the check
  for (genvar i = 0; i < Entries; i++) begin : g_entry_check
    a_complete_after_check :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        completion_sent[i] && !completion_info[i].exception |->
        part_done[i][0] && part_done[i][1]);

    a_replay_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_cycles_q[i] <= ($clog2(
        ReplayBound + 2
    ))'(ReplayBound));

    // An entry taken for a request is the last request from the next cycle,
    // so the failed answer that sets its cause in the same cycle is dropped
    a_taken_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        redispatch_grant[i] |=> last_sent_valid_q && (last_sent_q == $past(
        entry_id[i]
    )));
  end

  // Check results agree with the parts that wait for them
  for (genvar b = 0; b < SLICES; b++) begin : g_answer_check
    a_release_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) expect_check[b] |-> release_valid_i[b]);

    // A failing load is named with the boundary that its entry holds
    a_fail_boundary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_fail_valid[b] |-> check_fail[b].sq_id == entry_sq_id[check[b].index]);

    // Only a load without skip_stb1 fails its check
    a_skip_never_fails :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_fail_valid[b] |-> !entry_skip_stb1[check[b].index]);

    // Under SSBD no STB1 byte leaves in cycle 4
    a_ssbd_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ssbd_i && $past(
        ssbd_i
    ) && load_ok_o[b] &&
        (e3_q[b].uop.kind == UOP_LOAD) |-> (e3_q[b].fwd.stb1 & e3_q[b].uop.mask) == '0);
  end
`endif

endmodule
