// Load queue unit testbench

module csl_lq_tb;
  import csl_pkg::*;

`ifdef CSL_LQ_TB_SMALL
  // Small queue for quick runs and frequent wrap-around
  localparam csl_cfg_t Cfg = '{
      variant: VARIANT_A,
      banks: 4,
      stb1_entries: 16,
      stb2_entries: 112,
      window_entries: 8,
      lq_entries: 16,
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
`else
  localparam csl_cfg_t Cfg = CslCfgA;
`endif
  localparam int N = Cfg.lq_entries;
  localparam int SqDepth = Cfg.stb2_entries;
  localparam int GrantGap = 8;
  localparam int unsigned ReplayBound = (2 * N + 1) * GrantGap + 7 + N / 4 + 4;
  localparam int MshrCount = 4;
  localparam int Walks = 4;
  localparam int MinPhase = 1000;

  // Phase length in percent of the long form (+length=100)
  localparam int DefaultLength = 40;

  // Slot of the modelled bank pipeline
  typedef struct packed {
    logic         valid;
    csl_uop_t     uop;
    csl_tlb_rsp_t tlb;
    logic         hit;
  } stage_t;

  logic                                    clk;
  logic                                    rst_n;

  logic                                    dispatch_valid;
  csl_dispatch_t                           dispatch;
  logic                                    dispatch_ready;
  lq_id_t             [DISPATCH_WIDTH-1:0] dispatch_lq_id;
  csl_e3_t            [        SLICES-1:0] e3;
  logic               [        SLICES-1:0] check_rsp_valid;
  csl_check_rsp_t     [        SLICES-1:0] check_rsp;
  csl_e4_t            [        SLICES-1:0] e4;
  logic               [        SLICES-1:0] load_ok;
  logic                                    ssbd;
  logic               [        SLICES-1:0] release_valid;
  logic               [        SLICES-1:0] release_data;
  logic               [        SLICES-1:0] miss_rsp_valid;
  csl_miss_rsp_t      [        SLICES-1:0] miss_rsp;
  logic               [        SLICES-1:0] wake_valid;
  csl_wake_t          [        SLICES-1:0] wake;
  logic                                    mshr_freed;
  logic                                    walk_done_valid;
  walk_id_t                                walk_done_id;
  logic                                    walk_done_fault;
  logic                                    walk_done_access;
  sq_id_t                                  visible_sq_id;
  logic               [        SLICES-1:0] replay_valid;
  csl_uop_t           [        SLICES-1:0] replay_uop;
  logic               [        SLICES-1:0] replay_wake;
  logic               [        SLICES-1:0] replay_ready;
  csl_complete_slot_t [        SLICES-1:0] complete;
  logic                                    redispatch_valid;
  logic                                    redispatch_ready;
  csl_redispatch_t                         redispatch;
  logic               [               2:0] commit_loads;
  logic                                    flush_valid;
  csl_flush_t                              flush;
  logic                                    ev_order_violation;
  logic                                    ev_redispatch;
  logic               [DISPATCH_WIDTH-1:0] note_valid;
  va_t                [DISPATCH_WIDTH-1:0] note_addr;
  logic                                    probe_valid;
  line_t                                   probe_line;
  logic                                    tso;
  logic                                    hold_valid;
  lq_id_t                                  hold_lq_id;
  sq_id_t                                  sq_commit;

  int unsigned                             max_busy;
  int unsigned                             completions;
  int unsigned                             flushed_completions;
  int unsigned                             returns;
  int unsigned                             violations;
  int unsigned                             redispatches;
  int unsigned                             replays;
  int unsigned                             same_cycle;
  int unsigned                             exceptions;
  int unsigned                             split_faults;
  int unsigned                             flushes;
  int unsigned                             wraps;
  int unsigned                             squashes;
  int unsigned                             squashes_retired;
  int unsigned                             squash_halted;
  int unsigned                             failed_behind;
  int unsigned                             fail_flushed;
  int unsigned                             fail_pair;
  int unsigned                             fail_behind_cause;
  int unsigned                             fail_ahead_cause;
  int unsigned                             fail_squash;
  int unsigned                             causes_flushed;
  int unsigned                             fail_both_parts;
  int unsigned                             miss_fails;
  int unsigned                             miss_fail_woken;
  int unsigned                             miss_fail_granted;
  int unsigned                             miss_fail_fault;
  int unsigned                             fail_fault;

  csl_lq #(
      .Cfg        (Cfg),
      .ReplayBound(ReplayBound)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dispatch_valid_i    (dispatch_valid),
      .dispatch_i          (dispatch),
      .dispatch_ready_o    (dispatch_ready),
      .dispatch_lq_id_o    (dispatch_lq_id),
      .e3_i                (e3),
      .e4_i                (e4),
      .ssbd_i              (ssbd),
      .release_valid_i     (release_valid),
      .release_i           (release_data),
      .load_ok_o           (load_ok),
      .check_rsp_valid_i   (check_rsp_valid),
      .check_rsp_i         (check_rsp),
      .miss_rsp_valid_i    (miss_rsp_valid),
      .miss_rsp_i          (miss_rsp),
      .wake_valid_i        (wake_valid),
      .wake_i              (wake),
      .mshr_freed_i        (mshr_freed),
      .walk_done_valid_i   (walk_done_valid),
      .walk_done_id_i      (walk_done_id),
      .walk_done_fault_i   (walk_done_fault),
      .walk_done_access_i  (walk_done_access),
      .visible_sq_id_i     (visible_sq_id),
      .probe_valid_i       (probe_valid),
      .probe_line_i        (probe_line),
      .tso_i               (tso),
      .hold_valid_i        (hold_valid),
      .hold_lq_id_i        (hold_lq_id),
      .replay_valid_o      (replay_valid),
      .replay_uop_o        (replay_uop),
      .replay_wake_o       (replay_wake),
      .replay_ready_i      (replay_ready),
      .complete_o          (complete),
      .redispatch_valid_o  (redispatch_valid),
      .redispatch_ready_i  (redispatch_ready),
      .redispatch_o        (redispatch),
      .commit_loads_i      (commit_loads),
      .flush_valid_i       (flush_valid),
      .flush_i             (flush),
      .ev_order_violation_o(ev_order_violation),
      .ev_redispatch_o     (ev_redispatch),
      .bank_map_i          (MAP_FULL),
      .replay_hold_i       (1'b0)
  );

  csl_lq_ref #(
      .Cfg        (Cfg),
      .ReplayBound(ReplayBound)
  ) u_ref (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .dispatch_valid_i     (dispatch_valid),
      .dispatch_i           (dispatch),
      .dispatch_ready_i     (dispatch_ready),
      .dispatch_lq_id_i     (dispatch_lq_id),
      .e3_i                 (e3),
      .check_rsp_valid_i    (check_rsp_valid),
      .check_rsp_i          (check_rsp),
      .e4_i                 (e4),
      .release_valid_i      (release_valid),
      .release_i            (release_data),
      .load_ok_i            (load_ok),
      .miss_rsp_valid_i     (miss_rsp_valid),
      .miss_rsp_i           (miss_rsp),
      .wake_valid_i         (wake_valid),
      .wake_i               (wake),
      .mshr_freed_i         (mshr_freed),
      .walk_done_valid_i    (walk_done_valid),
      .walk_done_id_i       (walk_done_id),
      .walk_done_fault_i    (walk_done_fault),
      .walk_done_access_i   (walk_done_access),
      .visible_sq_id_i      (visible_sq_id),
      .probe_valid_i        (probe_valid),
      .probe_line_i         (probe_line),
      .tso_i                (tso),
      .hold_valid_i         (hold_valid),
      .hold_lq_id_i         (hold_lq_id),
      .sq_oldest_i          (sq_commit),
      .replay_valid_i       (replay_valid),
      .replay_uop_i         (replay_uop),
      .replay_wake_i        (replay_wake),
      .replay_ready_i       (replay_ready),
      .complete_i           (complete),
      .redispatch_valid_i   (redispatch_valid),
      .redispatch_ready_i   (redispatch_ready),
      .redispatch_i         (redispatch),
      .commit_loads_i       (commit_loads),
      .flush_valid_i        (flush_valid),
      .flush_i              (flush),
      .ev_order_violation_i (ev_order_violation),
      .ev_redispatch_i      (ev_redispatch),
      .note_valid_i         (note_valid),
      .note_addr_i          (note_addr),
      .max_busy_o           (max_busy),
      .completions_o        (completions),
      .flushed_completions_o(flushed_completions),
      .returns_o            (returns),
      .violations_o         (violations),
      .redispatches_o       (redispatches),
      .replays_o            (replays),
      .same_cycle_o         (same_cycle),
      .exceptions_o         (exceptions),
      .split_faults_o       (split_faults),
      .flushes_o            (flushes),
      .wraps_o              (wraps),
      .squashes_o           (squashes),
      .squashes_retired_o   (squashes_retired),
      .squash_halted_o      (squash_halted),
      .fail_flushed_o       (fail_flushed),
      .fail_pair_o          (fail_pair),
      .fail_behind_cause_o  (fail_behind_cause),
      .fail_ahead_cause_o   (fail_ahead_cause),
      .fail_squash_o        (fail_squash),
      .causes_flushed_o     (causes_flushed),
      .fail_both_parts_o    (fail_both_parts),
      .miss_fails_o         (miss_fails),
      .miss_fail_woken_o    (miss_fail_woken),
      .miss_fail_granted_o  (miss_fail_granted),
      .miss_fail_fault_o    (miss_fail_fault),
      .fail_fault_o         (fail_fault)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Knobs of the running phase, in percent
  int              p_dispatch;
  int              p_load;
  int              p_store;
  int              p_misaligned;
  int              p_tlb_miss;
  int              p_tlb_fault;
  int              p_cache_miss;
  int              p_check_wait;
  int              p_check_fail;
  int              p_release;
  int              p_grant;
  int              p_issue;
  int              p_flush;
  int              p_redispatch_ready;
  int              p_walk_error;
  int              p_walk_page;
  int              walk_delay;
  int              p_fill_error;
  int              p_retry;
  int              p_merge;
  int              p_probe;
  int              p_hold;
  int              p_tso_toggle;
  int              address_lines;
  bit              full_groups;

  // Group offered by a directed case instead of a random one
  bit              directed_valid;
  csl_dispatch_t   directed_group;
  va_t             directed_addr      [DISPATCH_WIDTH];

  // Core view of loads, by LQ index
  bit              l_valid            [             N];
  lq_id_t          l_id               [             N];
  rob_id_t         l_rob              [             N];
  mem_size_e       l_size             [             N];
  bit              l_uns              [             N];
  va_t             l_addr             [             N];
  sq_id_t          l_sq               [             N];
  bit              l_amo              [             N];
  bit              l_skip             [             N];
  bit              l_issued           [             N] [2];
  bit              l_done             [             N];
  bit              l_exc              [             N];

  // Core view of stores, by SQ index
  bit              s_valid            [       SqDepth];
  sq_id_t          s_id               [       SqDepth];
  lq_id_t          s_lq               [       SqDepth];
  va_t             s_addr             [       SqDepth];
  mem_size_e       s_size             [       SqDepth];
  bit              s_issued           [       SqDepth];
  longint          s_exec_at          [       SqDepth];

  lq_id_t          lq_head;
  lq_id_t          lq_tail;
  sq_id_t          sq_tail;
  rob_id_t         rob_next;
  longint unsigned cycle;
  bit              group_held;

  // Bank pipelines
  stage_t          arb                [        SLICES];
  stage_t          stage_e2           [        SLICES];
  stage_t          stage_e3           [        SLICES];
  stage_t          stage_e4           [        SLICES];

  // STB2 check results on their way to cycle 6
  typedef struct packed {
    logic           valid;
    csl_check_rsp_t rsp;
  } check_stage_t;
  check_stage_t check_c5       [   SLICES];
  check_stage_t check_c6       [   SLICES];
  check_stage_t check_next     [   SLICES];
  int           refused        [   SLICES];

  // Walker and MSHRs
  bit           walk_busy      [    Walks];
  longint       walk_due       [    Walks];
  bit           mshr_busy      [MshrCount];
  mshr_id_t     mshr_tag       [MshrCount];
  longint       mshr_due       [MshrCount];
  bit           freed_next;

  // Environment process control
  bit           environment_on;
  bit           reset_release;
  event         cycle_done;
  int           length_percent;

  // Pending core flush
  bit           flush_pending;
  longint       flush_at;
  csl_flush_t   flush_point;

  function automatic int percent();
    return $urandom_range(99, 0);
  endfunction

  function automatic lq_id_t lq_add(lq_id_t id, int amount);
    int index;
    bit wrap;
    index = int'(id[LQ_IDX_W-1:0]) + amount;
    wrap  = id[LQ_ID_W-1];
    if (index >= N) begin
      index -= N;
      wrap = !wrap;
    end
    return {wrap, LQ_IDX_W'(index)};
  endfunction

  function automatic sq_id_t sq_add(sq_id_t id, int amount);
    int index;
    bit wrap;
    index = int'(id[SQ_IDX_W-1:0]) + amount;
    wrap  = id[SQ_ID_W-1];
    if (index >= SqDepth) begin
      index -= SqDepth;
      wrap = !wrap;
    end
    return {wrap, SQ_IDX_W'(index)};
  endfunction

  function automatic int lq_count(lq_id_t from, lq_id_t to);
    int d;
    d = int'(to[LQ_IDX_W-1:0]) - int'(from[LQ_IDX_W-1:0]);
    if (from[LQ_ID_W-1] != to[LQ_ID_W-1]) d += N;
    return d;
  endfunction

  function automatic int sq_count(sq_id_t from, sq_id_t to);
    int d;
    d = int'(to[SQ_IDX_W-1:0]) - int'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) d += SqDepth;
    return d;
  endfunction

  function automatic pa_t translate(va_t va);
    return {va[PA_W-1:12] ^ 44'h0_0000_0abc, va[11:0]};
  endfunction

  function automatic va_t pick_address(mem_size_e size);
    va_t base;
    va_t addr;
    int  which;
    which = $urandom_range(3, 0);
    base  = (which == 3) ? 64'h0000_0000_2000_3fc0 : 64'h0000_0000_1000_0000 + 64'(which) * 64'h40;
    addr  = base + 64'($urandom_range(address_lines * 64 - 1, 0));
    if (percent() >= p_misaligned) addr = addr & ~64'((1 << size) - 1);
    return addr;
  endfunction

  function automatic logic [15:0] wide_mask(va_t addr, mem_size_e size);
    return ((16'd1 << (1 << size)) - 16'd1) << addr[2:0];
  endfunction

  function automatic bit crosses(va_t addr, mem_size_e size);
    return (int'(addr[2:0]) + (1 << size)) > 8;
  endfunction

  // Build a load part as the address unit would
  function automatic csl_uop_t load_part(int i, int part);
    csl_uop_t u;
    logic [15:0] m;
    u = '0;
    m = wide_mask(l_addr[i], l_size[i]);
    u.kind = UOP_LOAD;
    u.size = l_size[i];
    u.is_unsigned = l_uns[i];
    u.lq_id = l_id[i];
    u.sq_id = l_sq[i];
    u.split = crosses(l_addr[i], l_size[i]);
    u.part = 1'(part);
    u.va = part == 0 ? l_addr[i] : ((l_addr[i] & ~64'h7) + 64'd8);
    u.mask = part == 0 ? m[7:0] : m[15:8];
    u.skip_stb1 = l_skip[i];
    return u;
  endfunction

  function automatic csl_uop_t store_uop(int s);
    csl_uop_t u;
    logic [15:0] m;
    u = '0;
    m = wide_mask(s_addr[s], s_size[s]);
    u.kind = UOP_STORE;
    u.size = s_size[s];
    u.lq_id = s_lq[s];
    u.sq_id = s_id[s];
    u.va = s_addr[s];
    u.mask = m[7:0];
    return u;
  endfunction

  // Program order by distance from the oldest load and the oldest uncommitted
  // store, so that a point at the tail of a full queue stays after its head
  function automatic bit lq_before(lq_id_t id, lq_id_t point);
    return lq_count(lq_head, id) < lq_count(lq_head, point);
  endfunction

  function automatic bit sq_removed(sq_id_t id, sq_id_t point);
    return sq_count(sq_commit, id) < sq_count(sq_commit, sq_tail) &&
        sq_count(sq_commit, id) >= sq_count(sq_commit, point);
  endfunction

  function automatic bit lq_flushed(lq_id_t id);
    return flush_valid && !lq_before(id, flush.lq_id);
  endfunction

  function automatic bit uop_flushed(csl_uop_t u);
    if (!flush_valid) return 0;
    return (u.kind == UOP_STORE) ? sq_removed(u.sq_id, flush.sq_id) : lq_flushed(u.lq_id);
  endfunction

  task automatic clear_state();
    for (int i = 0; i < N; i++) l_valid[i] = 0;
    for (int s = 0; s < SqDepth; s++) s_valid[s] = 0;
    for (int b = 0; b < SLICES; b++) begin
      arb[b] = '0;
      stage_e2[b] = '0;
      stage_e3[b] = '0;
      stage_e4[b] = '0;
      check_c5[b] = '0;
      check_c6[b] = '0;
      check_next[b] = '0;
      refused[b] = 0;
    end
    for (int w = 0; w < Walks; w++) walk_busy[w] = 0;
    for (int m = 0; m < MshrCount; m++) mshr_busy[m] = 0;
    lq_head = '0;
    lq_tail = '0;
    sq_tail = '0;
    sq_commit = '0;
    freed_next = 0;
    flush_pending = 0;
    group_held = 0;
  endtask

  task automatic drive_idle();
    dispatch_valid = 0;
    dispatch = '0;
    note_valid = '0;
    note_addr = '0;
    e3 = '0;
    check_rsp_valid = '0;
    check_rsp = '0;
    release_valid = '0;
    release_data = '0;
    ssbd = percent() < 20;
    e4 = '0;
    miss_rsp_valid = '0;
    miss_rsp = '0;
    wake_valid = '0;
    wake = '0;
    mshr_freed = 0;
    walk_done_valid = 0;
    walk_done_id = '0;
    walk_done_fault = 0;
    walk_done_access = 0;
    replay_ready = '0;
    redispatch_ready = 0;
    commit_loads = '0;
    flush_valid = 0;
    flush = '0;
    probe_valid = 0;
    probe_line = '0;
    hold_valid = 0;
    hold_lq_id = '0;
  endtask

  // Translation outcome, decided as the part enters E3
  task automatic translate_part(int b);
    stage_t st;
    st = stage_e3[b];
    st.tlb = '0;
    st.tlb.pa = translate(st.uop.va);
    if (st.uop.kind == UOP_RETURN) begin
      stage_e3[b] = st;
      return;
    end
    if (st.uop.kind == UOP_STORE) begin
      st.tlb.hit  = 1;
      stage_e3[b] = st;
      return;
    end
    if (percent() < p_tlb_fault) begin
      st.tlb.fault = 1;
      st.tlb.cause = percent() < 50 ? CauseLoadPage : CauseLoadAccess;
    end else if (percent() < p_tlb_miss) begin
      int w;
      w = $urandom_range(Walks - 1, 0);
      if (!walk_busy[w]) begin
        walk_busy[w] = 1;
        if (walk_delay >= 0) walk_due[w] = longint'(cycle) + longint'(walk_delay);
        else walk_due[w] = longint'(cycle) + longint'($urandom_range(12, 0));
      end
      st.tlb.miss = 1;
      st.tlb.walk_id = walk_id_t'(w);
    end else begin
      st.tlb.hit = 1;
    end
    st.hit = percent() >= p_cache_miss;
    stage_e3[b] = st;
  endtask

  // Answers of cycle 4 for the part that was in E3
  task automatic answer_part(int b);
    stage_t st;
    st = stage_e4[b];
    if (!st.valid) return;
    e4[b].valid = 1;
    e4[b].uop   = st.uop;
    e4[b].raw   = {$urandom, $urandom};
    e4[b].data  = (st.uop.kind == UOP_RETURN) ? st.uop.data : {$urandom, $urandom};
    if (st.uop.kind != UOP_LOAD || !st.tlb.hit || st.tlb.fault) return;

    // Release of the data slot, and the check result due in cycle 6. A load
    // with skip_stb1 never fails.
    release_valid[b] = 1;
    release_data[b] = percent() < p_release;
    check_next[b].valid = !uop_flushed(st.uop);
    check_next[b].rsp = '0;
    check_next[b].rsp.lq_id = st.uop.lq_id;
    check_next[b].rsp.pass = 1;
    if (!st.uop.skip_stb1 && percent() < p_check_fail) begin
      check_next[b].rsp.pass = 0;
    end else if (percent() < p_check_wait && sq_older(visible_sq_id, st.uop.sq_id)) begin
      int span;
      span = sq_count(visible_sq_id, st.uop.sq_id);
      check_next[b].rsp.pass = 0;
      check_next[b].rsp.wait_store = 1;
      check_next[b].rsp.wait_sq_id = sq_add(visible_sq_id, $urandom_range(span - 1, 0));
    end

    // Miss handling
    if (!st.hit) begin
      int choice;
      miss_rsp_valid[b] = 1;
      miss_rsp[b].lq_id = st.uop.lq_id;
      miss_rsp[b].status = MISS_FULL;
      choice = -1;
      if (percent() < p_retry) begin
        miss_rsp[b].status = MISS_RETRY;
        return;
      end
      for (int m = 0; m < MshrCount; m++) begin
        if (mshr_busy[m] && mshr_due[m] > longint'(cycle) && percent() < p_merge) choice = m;
      end
      if (choice >= 0) begin
        miss_rsp[b].status  = MISS_MERGED;
        miss_rsp[b].mshr_id = mshr_tag[choice];
        return;
      end
      for (int m = 0; m < MshrCount; m++) begin
        if (!mshr_busy[m] && choice < 0) choice = m;
      end
      if (choice >= 0 && percent() >= 5) begin
        mshr_busy[choice] = 1;
        mshr_tag[choice] = mshr_id_t'(choice * 4 + $urandom_range(3, 0));
        mshr_due[choice] = longint'(cycle) + longint'($urandom_range(30, 1));
        miss_rsp[b].status = MISS_ALLOCATED;
        miss_rsp[b].mshr_id = mshr_tag[choice];
      end
    end
  endtask

  // Fills, walks and visibility of this cycle
  task automatic drive_events();
    int port;
    longint oldest;
    int chosen;

    port = 0;
    mshr_freed = freed_next || (percent() < 2);
    freed_next = 0;
    for (int m = 0; m < MshrCount; m++) begin
      if (mshr_busy[m] && mshr_due[m] <= longint'(cycle)) begin
        if (port < SLICES) begin
          wake_valid[port]   = 1;
          wake[port].mshr_id = mshr_tag[m];
          wake[port].error   = percent() < p_fill_error;
          port++;
          mshr_busy[m] = 0;
          freed_next   = 1;
        end else begin
          mshr_due[m] = longint'(cycle) + 1;
        end
      end
    end

    chosen = -1;
    oldest = 64'h7fff_ffff_ffff_ffff;
    for (int w = 0; w < Walks; w++) begin
      if (walk_busy[w] && walk_due[w] <= longint'(cycle) && walk_due[w] < oldest) begin
        chosen = w;
        oldest = walk_due[w];
      end
    end
    if (chosen >= 0) begin
      walk_done_valid = 1;
      walk_done_id = walk_id_t'(chosen);
      if (percent() < p_walk_error) begin
        if (percent() < p_walk_page) walk_done_fault = 1;
        else walk_done_access = 1;
      end
      walk_busy[chosen] = 0;
    end
  endtask

  // Core: commit stores and retire loads in order
  task automatic drive_commit();
    int retire;
    int limit;
    lq_id_t id;
    sq_id_t boundary;

    // A store completes three cycles after E3 and commits in a later cycle
    for (int k = 0; k < COMMIT_STORES; k++) begin
      int s;
      if (sq_commit == sq_tail) break;
      s = int'(sq_commit[SQ_IDX_W-1:0]);
      if (!s_issued[s] || s_exec_at[s] > longint'(cycle) - 4) break;
      if (lq_head != lq_tail && !sq_older(sq_commit, l_sq[int'(lq_head[LQ_IDX_W-1:0])])) break;
      sq_commit = sq_add(sq_commit, 1);
    end

    if (visible_sq_id != sq_commit && percent() < 40) visible_sq_id = sq_add(visible_sq_id, 1);

    retire = 0;
    limit = $urandom_range(COMMIT_LOADS, 0);
    id = lq_head;
    if (!redispatch_valid) begin
      while (retire < limit && id != lq_tail) begin
        int i;
        i = int'(id[LQ_IDX_W-1:0]);
        boundary = l_sq[i];
        if (!l_done[i]) break;
        if (flush_pending && !lq_before(id, flush_point.lq_id)) break;

        // A faulting load is never retired. The core traps on it and flushes it.
        if (l_exc[i]) begin
          flush_pending = 1;
          flush_at = longint'(cycle) + longint'($urandom_range(4, 1));
          flush_point.lq_id = id;
          flush_point.sq_id = boundary;
          break;
        end
        if (sq_older(sq_commit, boundary)) break;
        retire++;
        l_valid[i] = 0;
        id = lq_add(id, 1);
      end
    end
    commit_loads = 3'(retire);
    lq_head = id;
  endtask

  // Core flush to a point, removing younger work everywhere
  task automatic apply_flush(csl_flush_t point);
    if (flush_pending && !lq_before(flush_point.lq_id, point.lq_id)) flush_pending = 0;
    flush_valid = 1;
    flush = point;

    // Reuse the ROB ids of removed work, as the core does
    if (l_valid[int'(point.lq_id[LQ_IDX_W-1:0])] && l_id[int'(point.lq_id[LQ_IDX_W-1:0])] == point.lq_id) begin
      rob_next = l_rob[int'(point.lq_id[LQ_IDX_W-1:0])];
    end
    for (int i = 0; i < N; i++) begin
      if (l_valid[i] && !lq_before(l_id[i], point.lq_id)) l_valid[i] = 0;
    end
    for (int s = 0; s < SqDepth; s++) begin
      if (s_valid[s] && sq_removed(s_id[s], point.sq_id)) s_valid[s] = 0;
    end
    lq_tail = point.lq_id;
    sq_tail = point.sq_id;
    group_held = 0;
    for (int b = 0; b < SLICES; b++) begin
      if (stage_e2[b].valid && uop_flushed(stage_e2[b].uop)) stage_e2[b].valid = 0;
    end
  endtask

  task automatic drive_flush();
    if (flush_pending && flush_at <= longint'(cycle)) begin
      flush_pending = 0;
      apply_flush(flush_point);
    end else if (percent() < p_flush && lq_head != lq_tail && percent() < 20) begin
      // Flush to the tail, which removes no load
      csl_flush_t point;
      point.lq_id = lq_tail;
      point.sq_id = sq_tail;
      apply_flush(point);
    end else if (percent() < p_flush && lq_head != lq_tail) begin
      int pick;
      lq_id_t id;
      csl_flush_t point;
      pick = $urandom_range(lq_count(lq_head, lq_tail) - 1, 0);
      id = lq_add(lq_head, pick);
      point.lq_id = id;
      point.sq_id = l_sq[int'(id[LQ_IDX_W-1:0])];
      apply_flush(point);
    end
  endtask

  // Probe records, the barrier of an open fence and the ordering mode. A hold
  // names a load boundary between the head and the tail, both included.
  task automatic drive_probe();
    if (percent() < p_tso_toggle) tso = !tso;
    if (percent() < p_probe) begin
      pa_t pa;
      pa = translate(pick_address(SIZE_B));
      probe_valid = 1;
      probe_line = pa[PA_W-1:LINE_OFFSET_W];
    end
    if (percent() < p_hold) begin
      hold_valid = 1;
      hold_lq_id = lq_add(lq_head, $urandom_range(lq_count(lq_head, lq_tail), 0));
    end
  endtask

  // Core dispatch of a group, held until accepted
  task automatic drive_dispatch();
    if (flush_valid) return;
    if (directed_valid) begin
      dispatch = directed_group;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        note_addr[k]  = directed_addr[k];
        note_valid[k] = directed_group.slot[k].valid && (directed_group.slot[k].op == MEM_LOAD);
      end
      dispatch_valid = 1;
      return;
    end
    if (!group_held) begin
      if (percent() >= p_dispatch) return;
      dispatch   = '0;
      note_valid = '0;
      note_addr  = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        int r;
        mem_op_e op;
        r = percent();
        if (r < p_load) op = (percent() < 5) ? MEM_LR : MEM_LOAD;
        else if (r < p_load + p_store) op = MEM_STORE;
        else if (r < p_load + p_store + 3) op = MEM_AMO;
        else op = MEM_FENCE;
        if (full_groups) op = MEM_LOAD;
        dispatch.slot[k].valid = full_groups || percent() < 92;
        dispatch.slot[k].op = op;
        dispatch.slot[k].size = mem_size_e'($urandom_range(3, 0));
        dispatch.slot[k].is_unsigned = $urandom_range(1, 0);
        dispatch.slot[k].rob_id = rob_next;
        rob_next = rob_next + 1;
        note_addr[k] = pick_address(dispatch.slot[k].size);
        note_valid[k] = dispatch.slot[k].valid && (op inside {MEM_LOAD, MEM_LR});
      end
      group_held = 1;
    end
    dispatch_valid = 1;
  endtask

  // Record an accepted group
  task automatic accept_dispatch();
    sq_id_t sq;
    sq = sq_tail;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      csl_dispatch_slot_t slot;
      slot = dispatch.slot[k];
      if (!slot.valid) continue;
      if (slot.op inside {MEM_LOAD, MEM_LR, MEM_AMO}) begin
        int i;
        i = int'(dispatch_lq_id[k][LQ_IDX_W-1:0]);
        l_valid[i] = 1;
        l_id[i] = dispatch_lq_id[k];
        l_rob[i] = slot.rob_id;
        l_size[i] = slot.size;
        l_uns[i] = slot.is_unsigned;
        l_addr[i] = note_addr[k];
        l_sq[i] = sq;
        l_amo[i] = slot.op == MEM_AMO;
        l_skip[i] = percent() < 10;
        l_issued[i][0] = l_amo[i];
        l_issued[i][1] = l_amo[i] || !crosses(note_addr[k], slot.size);
        l_done[i] = l_amo[i];
        l_exc[i] = 0;
        lq_tail = lq_add(dispatch_lq_id[k], 1);
      end else if (slot.op == MEM_STORE) begin
        int s;
        s = int'(sq[SQ_IDX_W-1:0]);
        s_valid[s] = 1;
        s_id[s] = sq;
        s_lq[s] = dispatch_lq_id[k];
        s_addr[s] = note_addr[k];
        s_size[s] = slot.size;
        s_issued[s] = 0;
        sq = sq_add(sq, 1);
      end
    end
    sq_tail = sq;
    group_held = 0;
    directed_valid = 0;
  endtask

  // Bank arbitration: replay grant, else a new part or store
  task automatic arbitrate(int b);
    arb[b] = '0;
    if (replay_valid[b]) begin
      if (percent() < p_grant || refused[b] >= GrantGap - 1) begin
        replay_ready[b] = 1;
        refused[b] = 0;
        arb[b].valid = 1;
        arb[b].uop = replay_uop[b];
        return;
      end
      refused[b]++;
    end else begin
      refused[b] = 0;
    end
    if (percent() >= p_issue) return;
    if (percent() < 25) begin
      int start;
      start = $urandom_range(SqDepth - 1, 0);
      for (int k = 0; k < SqDepth; k++) begin
        int s;
        s = (start + k) % SqDepth;
        // Stores also enter the partner bank of their pair, as in variant B,
        // so that a store and a load of one granule can meet in E3
        if (s_valid[s] && !s_issued[s] && (bank_of(
                s_addr[s], Cfg.banks
            ) | 2'd1) == (SLICE_W'(b) | 2'd1)) begin
          s_issued[s]  = 1;
          s_exec_at[s] = longint'(cycle) + 2;
          arb[b].valid = 1;
          arb[b].uop   = store_uop(s);
          return;
        end
      end
    end else begin
      int start;
      start = $urandom_range(N - 1, 0);
      for (int k = 0; k < N; k++) begin
        int i;
        i = (start + k) % N;
        if (!l_valid[i]) continue;
        for (int p = 0; p < 2; p++) begin
          csl_uop_t u;
          if (l_issued[i][p]) continue;
          u = load_part(i, p);
          if (bank_of(u.va, Cfg.banks) != SLICE_W'(b)) continue;
          l_issued[i][p] = 1;
          arb[b].valid = 1;
          arb[b].uop = u;
          return;
        end
      end
    end
  endtask

  // Observe completions and redispatch requests
  task automatic observe();
    for (int k = 0; k < SLICES; k++) begin
      if (complete[k].valid) begin
        for (int i = 0; i < N; i++) begin
          if (l_valid[i] && l_rob[i] == complete[k].rob_id && !l_amo[i]) begin
            l_done[i] = 1;
            l_exc[i]  = complete[k].exception;
          end
        end
      end
    end
    if (redispatch_valid && redispatch_ready) begin
      if (!flush_pending || lq_before(redispatch.lq_id, flush_point.lq_id)) begin
        flush_pending = 1;
        flush_point.lq_id = redispatch.lq_id;
        flush_point.sq_id = redispatch.sq_id;
      end
      flush_at = longint'(cycle) + longint'($urandom_range(6, 1));
    end
  endtask

  // Run the environment from one process only. Every task is inlined at each
  // call, and a cycle body called from many places made the generated code
  // a third larger.
  always begin
    @(posedge clk);
    #1;
    if (environment_on) begin
      if (reset_release) begin
        rst_n = 1;
        reset_release = 0;
      end
      cycle_body();
      ->cycle_done;
    end
  end

  task automatic run_cycle();
    @(cycle_done);
  endtask

  // One clock cycle of the environment, from just after the edge
  task automatic cycle_body();
    cycle++;

    // Advance the bank pipelines
    for (int b = 0; b < SLICES; b++) begin
      stage_e4[b] = stage_e3[b];
      stage_e3[b] = stage_e2[b];
      stage_e2[b] = arb[b];
      arb[b] = '0;
    end

    drive_idle();
    drive_probe();
    drive_flush();

    // Move the check results along and kill those that a flush removes
    for (int b = 0; b < SLICES; b++) begin
      check_c6[b]   = check_c5[b];
      check_c5[b]   = check_next[b];
      check_next[b] = '0;
      if (check_c5[b].valid && lq_flushed(check_c5[b].rsp.lq_id)) begin
        check_c5[b].valid = 0;
      end
      check_rsp_valid[b] = check_c6[b].valid;
      check_rsp[b] = check_c6[b].rsp;
    end

    // E3 of this cycle
    for (int b = 0; b < SLICES; b++) begin
      if (stage_e3[b].valid) begin
        translate_part(b);
        e3[b].valid = 1;
        e3[b].uop   = stage_e3[b].uop;
        e3[b].tlb   = stage_e3[b].tlb;
        e3[b].hit   = stage_e3[b].hit;
        if (stage_e3[b].uop.kind == UOP_STORE && !stage_e3[b].tlb.hit) begin
          s_issued[int'(stage_e3[b].uop.sq_id[SQ_IDX_W-1:0])] = 0;
        end
      end
    end

    for (int b = 0; b < SLICES; b++) answer_part(b);
    drive_events();
    drive_commit();
    drive_dispatch();

    #1;
    if (dispatch_valid && dispatch_ready) accept_dispatch();
    for (int b = 0; b < SLICES; b++) arbitrate(b);
    redispatch_ready = redispatch_valid && !lq_flushed(redispatch.lq_id) &&
        (percent() < p_redispatch_ready);

    // Count failed checks of loads older than a request that the port keeps
    for (int b = 0; b < SLICES; b++) begin
      if (check_rsp_valid[b] && !check_rsp[b].pass && !check_rsp[b].wait_store &&
          redispatch_valid && !redispatch_ready && lq_before(
              check_rsp[b].lq_id, redispatch.lq_id
          ))
        failed_behind++;
    end
    observe();

    // The bank kills work of a flushed entry after E3
    if (flush_valid) begin
      for (int b = 0; b < SLICES; b++) begin
        if (stage_e3[b].valid && uop_flushed(stage_e3[b].uop)) stage_e3[b].valid = 0;
        if (arb[b].valid && arb[b].uop.kind != UOP_STORE && uop_flushed(arb[b].uop)) begin
          arb[b].valid = 0;
        end
      end
    end
  endtask

  task automatic set_defaults();
    p_dispatch = 50;
    p_load = 65;
    p_store = 25;
    p_misaligned = 30;
    p_tlb_miss = 8;
    p_tlb_fault = 2;
    p_cache_miss = 20;
    p_check_wait = 8;
    p_check_fail = 1;
    p_release = 85;
    p_grant = 60;
    p_issue = 70;
    p_flush = 1;
    p_redispatch_ready = 70;
    p_walk_error = 10;
    p_walk_page = 50;
    walk_delay = -1;
    p_fill_error = 3;
    p_retry = 5;
    p_merge = 40;
    p_probe = 0;
    p_hold = 0;
    p_tso_toggle = 0;
    address_lines = 4;
    full_groups = 0;
    tso = 0;
  endtask

  // Hold reset over a number of edges. The environment releases it just after
  // the last one and runs in that cycle.
  task automatic do_reset(int cycles);
    environment_on = 0;
    rst_n = 0;
    drive_idle();
    clear_state();
    repeat (cycles) @(posedge clk);
    reset_release  = 1;
    environment_on = 1;
  endtask

  task automatic run_phase(string name, int full_cycles);
    int unsigned completions_before;
    int cycles;
    cycles = full_cycles * length_percent / 100;
    if (cycles < MinPhase) cycles = MinPhase;
    completions_before = completions;
    $display("lq tb: phase %s, %0d cycles", name, cycles);
    for (int c = 0; c < cycles; c++) begin
      run_cycle();
      if (c % 5000 == 4999) begin
        $display("lq tb:   cycle %0d completions %0d returns %0d violations %0d redispatches %0d",
                 cycle, completions, returns, violations, redispatches);
      end
    end
    if (completions == completions_before) $fatal(1, "lq tb: phase %s completed no load", name);
  endtask

  // Require that a phase reached the events it was written for
  task automatic require(string what, int unsigned first, int unsigned last);
    if (last == first) $fatal(1, "lq tb: no %s seen in this phase", what);
    $display("lq tb:   %0d %s", last - first, what);
  endtask

  // Offer one group of 8-byte accesses to one address and wait until it is taken
  task automatic offer_group(mem_op_e op, int count, va_t addr);
    directed_group = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      directed_group.slot[k].valid = k < count;
      directed_group.slot[k].op = op;
      directed_group.slot[k].size = SIZE_D;
      directed_group.slot[k].rob_id = rob_next;
      rob_next = rob_next + 1;
      directed_addr[k] = addr;
    end
    directed_valid = 1;
    for (int c = 0; c < 20 && directed_valid; c++) run_cycle();
    if (directed_valid) $fatal(1, "lq tb: directed group not accepted");
  endtask

  // Let the queue drain with no new work
  task automatic drain(string name);
    int saved_dispatch;
    int saved_flush;
    saved_dispatch = p_dispatch;
    saved_flush = p_flush;
    p_dispatch = 0;
    p_flush = 0;
    for (int c = 0; c < 4000 && lq_head != lq_tail; c++) run_cycle();
    if (lq_head != lq_tail)
      $fatal(1, "lq tb: %s did not drain, %0d loads left", name, lq_count(lq_head, lq_tail));
    p_dispatch = saved_dispatch;
    p_flush = saved_flush;
    $display("lq tb: %s drained at cycle %0d", name, cycle);
  endtask

  // Quiet every random source but grants, retries and merges, and let the
  // queue drain and every walk and fill end before a load issued alone
  task automatic settle_alone(string name, int retry, int merge);
    set_defaults();
    p_dispatch = 0;
    p_issue = 0;
    p_flush = 0;
    p_tlb_miss = 0;
    p_tlb_fault = 0;
    p_check_wait = 0;
    p_check_fail = 0;
    p_cache_miss = 0;
    p_fill_error = 0;
    p_grant = 100;
    p_redispatch_ready = 100;
    p_retry = retry;
    p_merge = merge;
    for (int c = 0; c < 4000 && lq_head != lq_tail; c++) run_cycle();
    repeat (40) run_cycle();
    for (int m = 0; m < MshrCount; m++) begin
      if (mshr_busy[m]) $fatal(1, "lq tb: %s: MSHR %0d still busy", name, m);
    end
    for (int w = 0; w < Walks; w++) begin
      if (walk_busy[w]) $fatal(1, "lq tb: %s: walk %0d still busy", name, w);
    end
  endtask

  // Run a load issued alone until it leaves, noting the first request that
  // names it and whether it completed. The core accepts requests from cycle
  // ready_from on.
  task automatic watch_request(string name, int load, lq_id_t id, longint ready_from,
                               output longint seen, output bit done);
    p_cache_miss = 0;
    p_check_fail = 0;
    seen = -1;
    done = 0;
    for (int c = 0; c < 300 && l_valid[load] && l_id[load] == id; c++) begin
      p_redispatch_ready = longint'(cycle) + 1 >= ready_from ? 100 : 0;
      if (redispatch_valid && redispatch.lq_id == id && seen < 0) begin
        seen = longint'(cycle);
        if (!redispatch.skip_stb1) $fatal(1, "lq tb: %s: request without skip_stb1", name);
      end
      if (l_done[load]) done = 1;
      run_cycle();
    end
  endtask

  // Issue one 8-byte load alone, part by part in consecutive cycles, with the
  // cache outcome and check answer of each part given. A miss merges into an
  // MSHR that fills in the given cycle after the first E3 when that is above
  // zero, and is told to retry when it is below. The request for a failed
  // check must come four cycles after the E3 of the first failing part, which
  // is cycle 7 after issue, and then the load must not complete. A load whose
  // checks pass must complete.
  task automatic missed_check_case(string name, va_t addr, bit miss0, bit fail0, bit miss1,
                                   bit fail1, int fill_at, bit fill_error);
    int load;
    lq_id_t id;
    int parts;
    int bank[2];
    bit miss[2];
    bit failing[2];
    longint start;
    longint e3_at[2];
    longint expected;
    longint seen;
    bit done;
    int unsigned woken_before;
    int unsigned granted_before;
    int unsigned fault_before;
    csl_uop_t part_uop;

    // Settle with no other work in flight
    settle_alone(name, fill_at < 0 ? 100 : 0, fill_at > 0 ? 100 : 0);

    woken_before   = miss_fail_woken;
    granted_before = miss_fail_granted;
    fault_before   = miss_fail_fault;
    offer_group(MEM_LOAD, 1, addr);
    load = int'(lq_add(lq_tail, N - 1) & lq_id_t'(LQ_IDX_W'('1)));
    id = l_id[load];
    l_skip[load] = 0;
    parts = crosses(addr, SIZE_D) ? 2 : 1;
    miss = '{miss0, miss1};
    failing = '{fail0, fail1};
    for (int p = 0; p < parts; p++) bank[p] = int'(bank_of(load_part(load, p).va, Cfg.banks));

    // Part p enters E3 in cycle start + 2 + p
    start = longint'(cycle);
    e3_at = '{start + 2, start + 3};
    if (fill_at > 0) begin
      mshr_busy[0] = 1;
      mshr_tag[0]  = mshr_id_t'($urandom_range(3, 0));
      mshr_due[0]  = e3_at[0] + longint'(fill_at);
    end
    if (arb[bank[0]].valid) $fatal(1, "lq tb: %s: bank %0d slot taken", name, bank[0]);
    arb[bank[0]] = '0;
    arb[bank[0]].valid = 1;
    arb[bank[0]].uop = load_part(load, 0);
    l_issued[load][0] = 1;

    // Set the knobs that the translation and the answer of each part read
    for (int c = 1; c <= parts + 4; c++) begin
      longint next;
      next = longint'(cycle) + 1;
      for (int p = 0; p < parts; p++) begin
        if (next == e3_at[p]) p_cache_miss = miss[p] ? 100 : 0;
        if (next == e3_at[p] + 1) p_check_fail = failing[p] ? 100 : 0;
      end
      if (fill_error && fill_at > 0 && next == mshr_due[0]) p_fill_error = 100;
      run_cycle();
      p_fill_error = 0;
      if (c == 1 && parts == 2) begin
        if (arb[bank[1]].valid) $fatal(1, "lq tb: %s: bank %0d slot taken", name, bank[1]);
        part_uop = load_part(load, 1);
        arb[bank[1]] = '0;
        arb[bank[1]].valid = 1;
        arb[bank[1]].uop = part_uop;
        l_issued[load][1] = 1;
      end
    end

    // Let replays hit and pass, and watch for the request
    expected = -1;
    for (int p = parts - 1; p >= 0; p--) begin
      if (failing[p]) expected = e3_at[p] + 4;
    end
    watch_request(name, load, id, 0, seen, done);
    if (expected >= 0 && seen != expected)
      $fatal(
          1,
          "lq tb: %s: request in cycle %0d, expected %0d (first E3 in cycle %0d)",
          name,
          seen,
          expected,
          e3_at[0]
      );
    if (expected < 0 && seen >= 0)
      $fatal(1, "lq tb: %s: request in cycle %0d for a passing load", name, seen);
    if (expected < 0 && !done) $fatal(1, "lq tb: %s: the passing load did not complete", name);
    if (expected >= 0 && done) $fatal(1, "lq tb: %s: the requested load also completed", name);

    // Confirm that the failing miss met the fill, error or grant it was set up for
    if (expected >= 0 && fill_at > 0 && !fill_error && miss_fail_woken == woken_before)
      $fatal(1, "lq tb: %s: the fill did not wake the part by the answer cycle", name);
    if (expected >= 0 && fill_error && miss_fail_fault == fault_before)
      $fatal(1, "lq tb: %s: the fill error did not meet the answer", name);
    if (expected >= 0 && fill_at < 0 && miss_fail_granted == granted_before)
      $fatal(1, "lq tb: %s: the retry was not granted in the answer cycle", name);
    if (expected >= 0) $display("lq tb: %s: request in cycle 7", name);
    else $display("lq tb: %s: completed without a request", name);
  endtask

  // Issue one split 8-byte load alone and let the check of one part fail in
  // the cycle in which the load faults, cycle 6 after the failing part's
  // issue. The fault comes from a walk that ends with a page or access fault,
  // a FILL with error, a fault in E3, or is the held fault of part 1, taken
  // because part 0 has read the bank. The failing access hits the cache, or
  // misses and is told to retry. A failing access that misses can also meet
  // the FILL error of its own line. The failed answer wins, so the request must
  // come in the next cycle and the load must never complete. The core holds
  // the request for eight cycles, in which a completion would show.
  typedef enum int {
    MEET_WALK_PAGE,
    MEET_WALK_ACCESS,
    MEET_FILL_ERROR,
    MEET_E3_FAULT,
    MEET_HELD
  } meet_e;

  task automatic fault_meet_case(string name, meet_e meet, int fail_part, int fault_part,
                                 bit fail_missed);
    va_t addr;
    int load;
    lq_id_t id;
    int bank[2];
    int issue_at[2];
    bit tlb_miss[2];
    bit tlb_fault[2];
    bit cache_miss[2];
    bit failing[2];
    longint start;
    longint e3_at[2];
    longint answer_at;
    longint seen;
    bit done;
    int unsigned meets_before;

    addr = 64'h0000_0000_1000_003c;
    if (fault_part == fail_part ? !(meet == MEET_FILL_ERROR && fail_missed) :
        (meet == MEET_HELD && fail_part != 0) || (meet == MEET_FILL_ERROR && fail_missed))
      $fatal(1, "lq tb: %s: no such case", name);

    // Give each part its issue cycle and outcome
    issue_at = '{0, 1};
    tlb_miss = '{0, 0};
    tlb_fault = '{0, 0};
    cache_miss = '{0, 0};
    failing = '{0, 0};
    failing[fail_part] = 1;
    cache_miss[fail_part] = fail_missed;
    unique case (meet)
      MEET_WALK_PAGE, MEET_WALK_ACCESS: tlb_miss[fault_part] = 1;
      MEET_FILL_ERROR: cache_miss[fault_part] = 1;
      MEET_E3_FAULT: begin
        tlb_fault[fault_part] = 1;
        issue_at[fail_part]   = 0;
        issue_at[fault_part]  = 2;
      end
      MEET_HELD: tlb_fault[fault_part] = 1;
      default: ;
    endcase

    // Settle with no other work in flight
    settle_alone(name, fail_missed && meet != MEET_FILL_ERROR ? 100 : 0, 100);
    p_redispatch_ready = 0;

    meets_before = fail_fault;
    offer_group(MEM_LOAD, 1, addr);
    load = int'(lq_add(lq_tail, N - 1) & lq_id_t'(LQ_IDX_W'('1)));
    id = l_id[load];
    l_skip[load] = 0;
    for (int p = 0; p < 2; p++) bank[p] = int'(bank_of(load_part(load, p).va, Cfg.banks));

    // Time the walk or the FILL to end in the answer cycle
    start = longint'(cycle);
    for (int p = 0; p < 2; p++) e3_at[p] = start + 2 + longint'(issue_at[p]);
    answer_at = e3_at[fail_part] + 3;
    walk_delay = int'(answer_at - e3_at[fault_part]);
    p_walk_error = 100;
    p_walk_page = meet == MEET_WALK_PAGE ? 100 : 0;
    if (meet == MEET_FILL_ERROR) begin
      mshr_busy[0] = 1;
      mshr_tag[0]  = mshr_id_t'($urandom_range(3, 0));
      mshr_due[0]  = answer_at;
      p_fill_error = 100;
    end

    // Issue each part in its cycle and set the knobs that its E3 and answer read
    for (int c = 0; c <= 5; c++) begin
      longint next;
      for (int p = 0; p < 2; p++) begin
        if (longint'(cycle) != start + longint'(issue_at[p])) continue;
        if (arb[bank[p]].valid) $fatal(1, "lq tb: %s: bank %0d slot taken", name, bank[p]);
        arb[bank[p]] = '0;
        arb[bank[p]].valid = 1;
        arb[bank[p]].uop = load_part(load, p);
        l_issued[load][p] = 1;
      end
      next = longint'(cycle) + 1;
      for (int p = 0; p < 2; p++) begin
        if (next == e3_at[p]) begin
          p_tlb_miss   = tlb_miss[p] ? 100 : 0;
          p_tlb_fault  = tlb_fault[p] ? 100 : 0;
          p_cache_miss = cache_miss[p] ? 100 : 0;
        end
        if (next == e3_at[p] + 1) p_check_fail = failing[p] ? 100 : 0;
      end
      run_cycle();
    end

    // Watch for the request, and take it eight cycles after it comes
    p_tlb_miss  = 0;
    p_tlb_fault = 0;
    watch_request(name, load, id, answer_at + 9, seen, done);
    walk_delay = -1;
    if (fail_fault == meets_before)
      $fatal(
          1, "lq tb: %s: the fault did not meet the failed answer in cycle %0d", name, answer_at
      );
    if (seen != answer_at + 1)
      $fatal(1, "lq tb: %s: request in cycle %0d, expected %0d", name, seen, answer_at + 1);
    if (done) $fatal(1, "lq tb: %s: the requested load also completed", name);
    $display("lq tb: %s: request in cycle %0d after the issue of the failing part, no completion",
             name, seen - (start + longint'(issue_at[fail_part]) - 1));
  endtask

  initial begin
    int unsigned seed;
    int unsigned mark;
    int unsigned mark2;
    int unsigned mark3;
    int unsigned mark4;
    int unsigned mark5;
    int unsigned mark6;
    int unsigned mark7;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", length_percent)) length_percent = DefaultLength;
    void'($urandom(seed));
    $display("lq tb: seed %0d, %0d entries, replay bound %0d cycles, phases at %0d%%", seed, N,
             ReplayBound, length_percent);
    rob_next = '0;
    cycle = 0;
    failed_behind = 0;
    set_defaults();
    do_reset(5);

    // Plain hits, no misses or faults
    p_tlb_miss = 0;
    p_tlb_fault = 0;
    p_cache_miss = 0;
    p_check_wait = 0;
    p_check_fail = 0;
    p_flush = 0;
    p_misaligned = 0;
    run_phase("aligned hits", 3000);
    drain("aligned hits");

    // Split loads only
    p_misaligned = 100;
    mark = returns;
    run_phase("split loads", 3000);
    require("split returns", mark, returns);
    drain("split loads");

    // Dense store traffic on two lines for ordering violations
    set_defaults();
    p_tlb_miss = 0;
    p_tlb_fault = 0;
    p_check_fail = 0;
    p_store = 45;
    p_load = 50;
    address_lines = 1;
    mark = violations;
    mark2 = same_cycle;
    run_phase("store ordering", 6000);
    require("ordering violations", mark, violations);
    require("same-cycle store and load meetings", mark2, same_cycle);
    drain("store ordering");

    // Misses, walks and faults
    set_defaults();
    p_tlb_miss = 25;
    p_cache_miss = 50;
    p_fill_error = 5;
    p_walk_error = 20;
    mark = exceptions;
    run_phase("misses and walks", 8000);
    require("faulting completions", mark, exceptions);
    drain("misses and walks");

    // Split loads whose second part faults, alone or with the first
    set_defaults();
    p_misaligned = 100;
    p_tlb_miss = 25;
    p_cache_miss = 50;
    p_fill_error = 5;
    p_walk_error = 20;
    p_tlb_fault = 5;
    mark = split_faults;
    run_phase("split loads with faults", 4000);
    require("second-part faults", mark, split_faults);
    drain("split loads with faults");

    // Full queue with slow grants
    set_defaults();
    p_dispatch = 100;
    p_grant = 10;
    p_cache_miss = 40;
    run_phase("full queue", 8000);
    drain("full queue");

    // Flush to the tail of a full queue, which must keep every load
    set_defaults();
    full_groups = 1;
    p_dispatch = 100;
    p_issue = 0;
    p_flush = 0;
    p_check_fail = 0;

    // A fault would trap and flush the loads behind it
    p_tlb_fault = 0;
    p_walk_error = 0;
    p_fill_error = 0;
    for (int c = 0; c < 4 * N && lq_count(lq_head, lq_tail) < N; c++) run_cycle();
    if (lq_count(lq_head, lq_tail) != N)
      $fatal(1, "lq tb: queue not full, %0d loads", lq_count(lq_head, lq_tail));
    $display("lq tb: full queue of %0d loads flushed to its tail %h at cycle %0d", N, lq_tail,
             cycle + 1);
    flush_pending = 1;
    flush_at = longint'(cycle) + 1;
    flush_point.lq_id = lq_tail;
    flush_point.sq_id = sq_tail;
    repeat (4) run_cycle();
    for (int i = 0; i < N; i++) begin
      if (!l_valid[i]) $fatal(1, "lq tb: the flush to the tail removed load %0d", i);
    end
    full_groups = 0;
    p_dispatch = 0;
    p_issue = 70;
    mark = completions;
    drain("flush to the tail");
    if (completions - mark < N)
      $fatal(
          1, "lq tb: %0d of %0d loads completed after the flush to the tail", completions - mark, N
      );

    // Flush to the tail of a full STB2 in the cycle in which its oldest store
    // is in E3. The store's search must still find the younger load it
    // overlaps, which performed before.
    set_defaults();
    p_dispatch = 0;
    p_flush = 0;
    p_check_fail = 0;
    p_check_wait = 0;
    p_cache_miss = 0;
    p_tlb_miss = 0;
    p_tlb_fault = 0;
    for (int c = 0; c < 4000 && sq_commit != sq_tail; c++) run_cycle();
    if (sq_commit != sq_tail) $fatal(1, "lq tb: stores left before the full STB2 case");
    p_issue = 0;
    begin
      va_t addr;
      int  store;
      int  load;
      int  bank;
      addr  = 64'h0000_0000_1000_0008;
      bank  = int'(bank_of(addr, Cfg.banks));
      store = int'(sq_tail[SQ_IDX_W-1:0]);
      offer_group(MEM_STORE, 1, addr);
      offer_group(MEM_LOAD, 1, addr);
      load = int'(lq_add(lq_tail, N - 1) & lq_id_t'(LQ_IDX_W'('1)));
      arb[bank] = '0;
      arb[bank].valid = 1;
      arb[bank].uop = load_part(load, 0);
      l_issued[load][0] = 1;
      repeat (8) run_cycle();
      for (int g = 0; g < (SqDepth - 1 + 3) / 4; g++) begin
        offer_group(MEM_STORE, (g < (SqDepth - 1) / 4) ? 4 : (SqDepth - 1) % 4, addr + 64'h100);
      end
      if (sq_count(sq_commit, sq_tail) != SqDepth || int'(sq_commit[SQ_IDX_W-1:0]) != store)
        $fatal(
            1, "lq tb: STB2 holds %0d stores, expected %0d", sq_count(sq_commit, sq_tail), SqDepth
        );
      mark = violations;
      arb[bank] = '0;
      arb[bank].valid = 1;
      arb[bank].uop = store_uop(store);
      s_issued[store] = 1;
      s_exec_at[store] = longint'(cycle) + 2;
      $display("lq tb: full STB2 flushed to its tail %h while store %h is in E3 at cycle %0d",
               sq_tail, s_id[store], cycle + 2);
      flush_pending = 1;
      flush_at = longint'(cycle) + 2;
      flush_point.lq_id = lq_tail;
      flush_point.sq_id = sq_tail;
      repeat (8) run_cycle();
      require("ordering violations of the store at the head of the full STB2", mark, violations);
    end
    p_issue = 70;
    drain("flush to the tail of a full STB2");

    // Mixed traffic with flushes
    set_defaults();
    p_flush = 3;
    mark = flushes;
    mark2 = wraps;
    mark3 = flushed_completions;
    run_phase("random", 30000);
    require("flushes", mark, flushes);
    require("identifier wraps", mark2, wraps);
    require("completions in the cycle of the flush that removes them", mark3, flushed_completions);

    // Reset in the middle of traffic, dispatch in the first cycle after it
    $display("lq tb: reset under traffic at cycle %0d", cycle);
    do_reset(3);
    set_defaults();
    p_dispatch = 100;
    run_cycle();
    if (dispatch_ready) $fatal(1, "lq tb: dispatch accepted in the first cycle after reset");
    run_phase("after reset", 20000);
    drain("after reset");

    // Split loads with one part faulted or failed and the other performed on
    // the probed line. Fill errors are left out, so that a faulting part is
    // never translated.
    set_defaults();
    p_probe = 20;
    p_hold = 5;
    p_misaligned = 70;
    p_tlb_fault = 10;
    p_check_fail = 5;
    p_fill_error = 0;
    address_lines = 1;
    mark = squash_halted;
    run_phase("probes, faulted and failed parts", 6000);
    require("probes of loads with a part that faulted or failed", mark, squash_halted);
    drain("probes, faulted and failed parts");

    // Probe records against performed loads, with barriers, in RVWMO and TSO
    set_defaults();
    p_probe = 20;
    p_hold = 10;
    address_lines = 1;
    mark = squashes;
    run_phase("probes, RVWMO", 6000);
    require("probe squashes", mark, squashes);
    drain("probes, RVWMO");

    set_defaults();
    p_probe = 20;
    p_hold = 5;
    p_tso_toggle = 3;
    p_flush = 2;
    address_lines = 2;
    mark = squashes;
    run_phase("probes, mode changes", 6000);
    require("probe squashes", mark, squashes);
    drain("probes, mode changes");
    $display("lq tb: %0d probe squashes left out because the load retired in the squash cycle",
             squashes_retired);

    // Failed checks while the port holds a request for a younger load. The
    // failed load keeps its cause and is requested after that flush.
    set_defaults();
    p_check_fail = 25;
    p_redispatch_ready = 10;
    p_flush = 0;
    mark = failed_behind;
    run_phase("failed checks behind a held request", MinPhase);
    require("failed checks older than the held request", mark, failed_behind);
    drain("failed checks behind a held request");

    // Failed checks that meet each other, the flush of their cycle, older and
    // younger causes, and probe squashes
    set_defaults();
    p_check_fail = 30;
    p_misaligned = 60;
    p_flush = 4;
    p_probe = 20;
    p_hold = 5;
    address_lines = 1;
    mark = fail_flushed;
    mark2 = fail_pair;
    mark3 = fail_behind_cause;
    mark4 = fail_ahead_cause;
    mark5 = fail_squash;
    mark6 = causes_flushed;
    run_phase("failed checks among other causes", 4000);
    require("failed checks removed by the flush of their cycle", mark, fail_flushed);
    require("cycles with failed checks of two loads", mark2, fail_pair);
    require("failed checks behind an older cause", mark3, fail_behind_cause);
    require("failed checks ahead of a younger cause", mark4, fail_ahead_cause);
    require("failed checks beside a probe squash of another load", mark5, fail_squash);
    require("cycles whose flush removes every cause", mark6, causes_flushed);
    drain("failed checks among other causes");

    // Split loads whose two parts fail in one cycle on two slices
    set_defaults();
    p_check_fail = 80;
    p_misaligned = 90;
    p_flush = 0;
    mark7 = fail_both_parts;
    run_phase("split loads failing on both parts", 20000);
    require("split loads that fail on both parts in one cycle", mark7, fail_both_parts);
    drain("split loads failing on both parts");

    // Failed checks of accesses that missed the cache, beside merges, fills
    // in the cycles up to the answer, fill errors, retries granted in the
    // answer cycle, split loads, walks, flushes and probe squashes
    set_defaults();
    p_cache_miss = 60;
    p_check_fail = 30;
    p_misaligned = 50;
    p_tlb_miss = 10;
    p_tlb_fault = 4;
    p_fill_error = 10;
    p_retry = 25;
    p_merge = 90;
    p_grant = 90;
    p_flush = 3;
    p_probe = 10;
    p_hold = 5;
    address_lines = 2;
    mark = miss_fails;
    mark2 = miss_fail_woken;
    mark3 = miss_fail_granted;
    mark4 = miss_fail_fault;
    run_phase("failed checks of missed accesses", 20000);
    require("failed checks of accesses that missed", mark, miss_fails);
    require("failed checks of missed parts woken by their fill", mark2, miss_fail_woken);
    require("failed checks of missed parts granted in the answer cycle", mark3, miss_fail_granted);
    require("failed checks of missed parts of a faulting load", mark4, miss_fail_fault);
    drain("failed checks of missed accesses");

    // One load at a time: the request for a failed check comes in cycle 7
    // whether the access read the cache or missed
    missed_check_case("hit failing", 64'h0000_0000_1000_0008, 0, 1, 0, 0, 0, 0);
    missed_check_case("miss failing", 64'h0000_0000_1000_0008, 1, 1, 0, 0, 0, 0);
    missed_check_case("merged miss failing, fill in cycle 5", 64'h0000_0000_1000_0010, 1, 1, 0, 0,
                      2, 0);
    missed_check_case("merged miss failing, fill in cycle 6", 64'h0000_0000_1000_0010, 1, 1, 0, 0,
                      3, 0);
    missed_check_case("merged miss failing, fill error in cycle 6", 64'h0000_0000_1000_0018, 1, 1,
                      0, 0, 3, 1);
    missed_check_case("retried miss failing, granted in cycle 6", 64'h0000_0000_1000_0020, 1, 1, 0,
                      0, -1, 0);
    missed_check_case("miss passing", 64'h0000_0000_1000_0028, 1, 0, 0, 0, 0, 0);
    missed_check_case("split load, hit passing and miss failing", 64'h0000_0000_1000_003c, 0, 0, 1,
                      1, 0, 0);
    missed_check_case("split load, miss failing and hit passing", 64'h0000_0000_1000_003c, 1, 1, 0,
                      0, 0, 0);

    // One split load at a time: a fault of the load in the cycle in which the
    // check of a part fails leaves the request alone
    for (int fail_part = 0; fail_part < 2; fail_part++) begin
      string part_name;
      part_name = $sformatf("part %0d failing", fail_part);
      fault_meet_case({"walk page fault, ", part_name}, MEET_WALK_PAGE, fail_part, 1 - fail_part,
                      0);
      fault_meet_case({"walk access fault, ", part_name}, MEET_WALK_ACCESS, fail_part,
                      1 - fail_part, 0);
      fault_meet_case({"fill error, ", part_name}, MEET_FILL_ERROR, fail_part, 1 - fail_part, 0);
      fault_meet_case({"E3 fault, ", part_name}, MEET_E3_FAULT, fail_part, 1 - fail_part, 0);
      fault_meet_case({"fill error of its own line, missed ", part_name}, MEET_FILL_ERROR,
                      fail_part, fail_part, 1);
    end
    fault_meet_case("held fault of part 1, part 0 failing", MEET_HELD, 0, 1, 0);
    fault_meet_case("walk page fault, missed part 1 failing", MEET_WALK_PAGE, 1, 0, 1);
    fault_meet_case("E3 fault, missed part 1 failing", MEET_E3_FAULT, 1, 0, 1);

    $display("lq tb: %0d completions, %0d returns, %0d replays, %0d violations, %0d redispatches",
             completions, returns, replays, violations, redispatches);
    $display("lq tb: longest wait from last event to completion %0d cycles (bound %0d)", max_busy,
             ReplayBound);
    $display("TEST PASSED");
    $finish;
  end

endmodule
