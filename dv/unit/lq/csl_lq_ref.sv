// Load queue reference model

module csl_lq_ref
  import csl_pkg::*;
#(
    parameter csl_cfg_t    Cfg         = CslCfgA,
    parameter int unsigned ReplayBound = 1000
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               dispatch_valid_i,
    input csl_dispatch_t                      dispatch_i,
    input logic                               dispatch_ready_i,
    input lq_id_t        [DISPATCH_WIDTH-1:0] dispatch_lq_id_i,

    input csl_e3_t        [SLICES-1:0] e3_i,
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i,
    input csl_e4_t        [SLICES-1:0] e4_i,
    input logic           [SLICES-1:0] release_valid_i,
    input logic           [SLICES-1:0] release_i,
    input logic           [SLICES-1:0] load_ok_i,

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

    // Probe record in the cycle before its acknowledgement, mode and barrier
    input logic   probe_valid_i,
    input line_t  probe_line_i,
    input logic   tso_i,
    input logic   hold_valid_i,
    input lq_id_t hold_lq_id_i,

    // Oldest store not yet committed, as the core sees it after this cycle's commits
    input sq_id_t sq_oldest_i,

    input logic     [SLICES-1:0] replay_valid_i,
    input csl_uop_t [SLICES-1:0] replay_uop_i,
    input logic     [SLICES-1:0] replay_wake_i,
    input logic     [SLICES-1:0] replay_ready_i,

    input csl_complete_slot_t [SLICES-1:0] complete_i,
    input logic                            redispatch_valid_i,
    input logic                            redispatch_ready_i,
    input csl_redispatch_t                 redispatch_i,
    input logic               [       2:0] commit_loads_i,
    input logic                            flush_valid_i,
    input csl_flush_t                      flush_i,
    input logic                            ev_order_violation_i,
    input logic                            ev_redispatch_i,

    // Load addresses as issued by the core, one per dispatch slot
    input logic [DISPATCH_WIDTH-1:0] note_valid_i,
    input va_t  [DISPATCH_WIDTH-1:0] note_addr_i,

    output int unsigned max_busy_o,
    output int unsigned completions_o,
    output int unsigned flushed_completions_o,
    output int unsigned returns_o,
    output int unsigned violations_o,
    output int unsigned redispatches_o,
    output int unsigned replays_o,
    output int unsigned same_cycle_o,
    output int unsigned exceptions_o,
    output int unsigned split_faults_o,
    output int unsigned flushes_o,
    output int unsigned wraps_o,
    output int unsigned squashes_o,
    output int unsigned squashes_retired_o,
    output int unsigned squash_halted_o,
    output int unsigned fail_flushed_o,
    output int unsigned fail_pair_o,
    output int unsigned fail_behind_cause_o,
    output int unsigned fail_ahead_cause_o,
    output int unsigned fail_squash_o,
    output int unsigned causes_flushed_o,
    output int unsigned fail_both_parts_o,
    output int unsigned miss_fails_o,
    output int unsigned miss_fail_woken_o,
    output int unsigned miss_fail_granted_o,
    output int unsigned miss_fail_fault_o,
    output int unsigned fail_fault_o
);

  localparam int N = Cfg.lq_entries;

  // Cycles from the event to the grant that the replay bound leaves, one before E2
  localparam int unsigned ReplayGrantLatency = 6;

  typedef enum int {
    S_IDLE,
    S_PIPE,
    S_FILL,
    S_MSHR,
    S_WALK,
    S_STORE,
    S_READY,
    S_DONE,
    S_CHECK
  } pstate_e;

  // Entry state
  bit                     m_valid       [     N];
  bit                     m_wrap        [     N];
  bit                     m_amo         [     N];
  rob_id_t                m_rob         [     N];
  mem_size_e              m_size        [     N];
  bit                     m_uns         [     N];
  va_t                    m_addr        [     N];
  bit                     m_split       [     N];
  pstate_e                m_state       [     N] [2];
  int                     m_tag         [     N] [2];
  bit                     m_woken       [     N] [2];
  logic            [63:0] m_raw         [     N] [2];
  logic            [52:0] m_gran        [     N] [2];
  logic            [ 7:0] m_mask        [     N] [2];
  sq_id_t                 m_sq          [     N];
  bit                     m_skip        [     N];
  bit                     m_ret_sent    [     N];
  bit                     m_pending     [     N];
  bit                     m_completed   [     N];
  bit                     m_exc         [     N];
  logic            [ 4:0] m_cause       [     N];
  bit                     m_exc_part    [     N];
  bit                     m_held        [     N];
  bit                     m_halted      [     N];
  bit                     m_tso         [     N];
  bit                     m_known       [     N] [2];
  bit                     m_fault       [     N] [2];
  bit                     m_failed      [     N] [2];
  bit                     m_fail_seen   [     N];
  bit                     m_watch       [     N];
  bit                     m_squash      [     N];
  bit                     m_viol        [     N];
  bit                     m_viol_next   [     N];
  bit                     m_fail        [     N];
  int unsigned            m_busy        [     N];

  lq_id_t                 m_head;
  lq_id_t                 m_order_head;
  lq_id_t                 m_tail;
  int                     m_count;
  int                     m_ready_count;
  bit                     m_active;
  bit                     d_free;
  bit                     d_wait;
  lq_id_t                 d_wait_id;
  bit                     m_ev_order;
  bit                     m_owed;
  lq_id_t                 m_owed_id;

  // Slice results registered for cycle 4
  bit                     r_valid       [SLICES];
  csl_e3_t                r_e3          [SLICES];
  bit                     r_walk_seen   [SLICES];
  bit                     r_walk_fault  [SLICES];
  bit                     r_walk_access [SLICES];

  // Replay waits of each entry: parts 0 and 1, then the split return
  bit                     w_on          [     N] [3];
  longint unsigned        w_since       [     N] [3];
  int unsigned            w_lost        [     N] [3];

  // Checked accesses on their way to the check result, one and two cycles
  // after cycle 4, and whether each read the cache
  bit                     f_valid       [SLICES] [2];
  bit                     f_hit         [SLICES] [2];
  lq_id_t                 f_id          [SLICES] [2];
  int                     f_part        [SLICES] [2];

  longint unsigned        cycle;
  longint unsigned        trace_from;

  function automatic lq_id_t id_of(int i);
    return {m_wrap[i], LQ_IDX_W'(i)};
  endfunction

  function automatic lq_id_t add_id(lq_id_t id, int amount);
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

  function automatic int distance(lq_id_t from, lq_id_t to);
    int d;
    d = int'(to[LQ_IDX_W-1:0]) - int'(from[LQ_IDX_W-1:0]);
    if (from[LQ_ID_W-1] != to[LQ_ID_W-1]) d += N;
    return d;
  endfunction

  // Program order of a live load against a point between the head and the tail,
  // both included, by distance from the head at the start of the cycle
  function automatic bit precedes(lq_id_t id, lq_id_t point);
    return distance(m_order_head, id) < distance(m_order_head, point);
  endfunction

  function automatic bit flushed(lq_id_t id);
    return flush_valid_i && !precedes(id, flush_i.lq_id);
  endfunction

  // Stores in flight lie between the oldest uncommitted store and the tail
  function automatic int sq_distance(sq_id_t from, sq_id_t to);
    int d;
    d = int'(to[SQ_IDX_W-1:0]) - int'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) d += Cfg.stb2_entries;
    return d;
  endfunction

  function automatic bit store_flushed(sq_id_t id);
    return flush_valid_i && sq_distance(sq_oldest_i, id) >= sq_distance(sq_oldest_i, flush_i.sq_id);
  endfunction

  function automatic va_t part_va(int i, int p);
    return p == 0 ? m_addr[i] : ((m_addr[i] & ~64'h7) + 64'd8);
  endfunction

  function automatic logic [7:0] part_mask(int i, int p);
    logic [15:0] m;
    m = ((16'd1 << (1 << m_size[i])) - 16'd1) << m_addr[i][2:0];
    return p == 0 ? m[7:0] : m[15:8];
  endfunction

  function automatic bit is_split(int i);
    return (int'(m_addr[i][2:0]) + (1 << m_size[i])) > 8;
  endfunction

  function automatic logic [63:0] assembled(int i);
    logic [7:0] bytes[16];
    logic [63:0] value;
    int n;
    for (int j = 0; j < 8; j++) begin
      bytes[j]   = m_raw[i][0][8*j+:8];
      bytes[j+8] = m_raw[i][1][8*j+:8];
    end
    n = 1 << m_size[i];
    value = '0;
    for (int j = 0; j < n; j++) value[8*j+:8] = bytes[int'(m_addr[i][2:0])+j];
    if (!m_uns[i] && n < 8 && value[8*n-1]) begin
      for (int j = 8 * n; j < 64; j++) value[j] = 1'b1;
    end
    return value;
  endfunction

  function automatic string describe(int i);
    string text;
    text = $sformatf(
        "entry %0d id %h valid %0b amo %0b split %0b halted %0b fail %0b viol %0b tso %0b",
        i,
        id_of(
            i
        ),
        m_valid[i],
        m_amo[i],
        m_split[i],
        m_halted[i],
        m_fail_seen[i],
        m_viol[i],
        m_tso[i]
    );
    for (int p = 0; p < 2; p++) begin
      text = {
        text,
        $sformatf(
            ", part %0d %s line %h known %0b fault %0b failed %0b",
            p,
            m_state[i][p].name(),
            m_gran[i][p][PA_W-4:LINE_OFFSET_W-3],
            m_known[i][p],
            m_fault[i][p],
            m_failed[i][p]
        )
      };
    end
    return text;
  endfunction

  function automatic bit tracing();
    return cycle >= trace_from;
  endfunction

  function automatic void fail(string what);
    $display("lq ref: head %h tail %h, register free %0b, waiting request %0b %h, owed %0b %h",
             m_head, m_tail, d_free, d_wait, d_wait_id, m_owed, m_owed_id);
    if (redispatch_valid_i) begin
      $display("lq ref: the LQ names lq id %h rob %0d skip %0b", redispatch_i.lq_id,
               redispatch_i.rob_id, redispatch_i.skip_stb1);
      $display("lq ref: %s", describe(int'(redispatch_i.lq_id[LQ_IDX_W-1:0])));
    end
    $fatal(1, "lq ref: cycle %0d: %s", cycle, what);
  endfunction

  // A load with a cause that a request may name: a violation or squash, or a failed check
  function automatic bit has_cause(int i);
    return m_valid[i] && (m_viol[i] || m_fail[i]);
  endfunction

  // Entry of an LQ id in flight, or -1
  function automatic int entry_of(lq_id_t id);
    int i;
    i = int'(id[LQ_IDX_W-1:0]);
    if (i >= N || !m_valid[i] || m_wrap[i] != id[LQ_ID_W-1]) return -1;
    return i;
  endfunction

  // Bank of a part, or of the split return (slot 2)
  function automatic int slot_bank(int i, int slot);
    return int'(bank_of(slot == 2 ? m_addr[i] : part_va(i, slot), Cfg.banks));
  endfunction

  // The part or split return waits for a replay slot of its bank
  function automatic bit waits_replay(int i, int p, bit ret, int bank);
    if (!m_valid[i] || m_halted[i]) return 0;
    if (ret)
      return m_split[i] && !m_ret_sent[i] && m_state[i][0] == S_DONE && m_state[i][1] == S_DONE &&
          bank_of(
          m_addr[i], Cfg.banks
      ) == SLICE_W'(bank);
    return m_state[i][p] == S_READY && bank_of(part_va(i, p), Cfg.banks) == SLICE_W'(bank);
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < N; i++) begin
      m_valid[i] = 0;
      m_pending[i] = 0;
      m_viol[i] = 0;
      m_viol_next[i] = 0;
      m_fail[i] = 0;
      m_busy[i] = 0;
      m_squash[i] = 0;
      m_watch[i] = 0;
      w_on[i] = '{0, 0, 0};
    end
    m_owed = 0;
    m_head = '0;
    m_order_head = '0;
    m_tail = '0;
    m_count = 0;
    m_ready_count = 0;
    m_active = 0;
    d_free = 1;
    d_wait = 0;
    m_ev_order = 0;
    for (int b = 0; b < SLICES; b++) begin
      r_valid[b] = 0;
      f_valid[b][0] = 0;
      f_valid[b][1] = 0;
    end
  endfunction

  initial begin
    max_busy_o = 0;
    completions_o = 0;
    flushed_completions_o = 0;
    returns_o = 0;
    violations_o = 0;
    redispatches_o = 0;
    replays_o = 0;
    same_cycle_o = 0;
    exceptions_o = 0;
    split_faults_o = 0;
    flushes_o = 0;
    wraps_o = 0;
    squashes_o = 0;
    squashes_retired_o = 0;
    squash_halted_o = 0;
    fail_flushed_o = 0;
    fail_pair_o = 0;
    fail_behind_cause_o = 0;
    fail_ahead_cause_o = 0;
    fail_squash_o = 0;
    causes_flushed_o = 0;
    fail_both_parts_o = 0;
    miss_fails_o = 0;
    miss_fail_woken_o = 0;
    miss_fail_granted_o = 0;
    miss_fail_fault_o = 0;
    fail_fault_o = 0;
    cycle = 0;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = '1;
    reset_model();
  end

  always @(negedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      reset_model();
    end else begin
      check_and_step();
    end
  end

  function automatic bit retiring(lq_id_t id);
    return distance(m_order_head, id) < int'(commit_loads_i);
  endfunction

  function automatic bit on_probe_line(int i, int p);
    // The granule holds PA[55:3] from bit 0
    return m_gran[i][p][PA_W-4:LINE_OFFSET_W-3] == probe_line_i;
  endfunction

  // Part 1 exists once a result shows the load split, and counts until then
  function automatic bit part_exists(int i, int p);
    return p == 0 || m_split[i] || m_state[i][0] == S_IDLE;
  endfunction

  // Last bank read hit with a translation, and its check has not gone against it
  function automatic bit part_performed(int i, int p);
    return part_exists(i, p) && m_state[i][p] inside {S_CHECK, S_DONE} && m_known[i][p] &&
        !m_fault[i][p] && !m_failed[i][p];
  endfunction

  function automatic bit part_open(int i, int p);
    if (!part_exists(i, p)) return 0;
    return m_fail_seen[i] || m_fault[i][p] || m_state[i][p] != S_DONE;
  endfunction

  // Judge a probe of probe_line_i, which comes in the cycle before the
  // acknowledgement (a - 1). The state read here is the one left by a - 2.
  function automatic void record_probe();
    bit older_open[N];
    bit older_open_line[N];
    bit open_any;
    bit open_line;

    // Open loads, accumulated from the head in program order
    open_any  = 0;
    open_line = 0;
    for (int k = 0; k < m_count; k++) begin
      int j;
      j = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
      older_open[j] = open_any;
      older_open_line[j] = open_line;
      if (!m_valid[j] || m_amo[j]) continue;
      for (int p = 0; p < 2; p++) begin
        if (!part_open(j, p)) continue;
        open_any = 1;
        if (!m_known[j][p] || m_fault[j][p] || on_probe_line(j, p)) open_line = 1;
      end
    end

    if (tracing()) begin
      for (int k = 0; k < m_count; k++) begin
        int j;
        j = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
        $display("lq ref:   %s", describe(j));
      end
    end

    // Candidates and their squash causes
    for (int k = 0; k < m_count; k++) begin
      int i;
      bit candidate;
      bit tso_applies;
      i = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
      if (!m_valid[i] || m_amo[i] || flushed(id_of(i)) || retiring(id_of(i))) continue;

      // Count and skip a load with a faulted part on the probed line, which returns no value
      if (m_fault[i][0] || m_fault[i][1]) begin
        for (int p = 0; p < 2; p++) begin
          if (part_performed(i, p) && on_probe_line(i, p)) begin
            squash_halted_o++;
            break;
          end
        end
        continue;
      end
      candidate = 0;
      for (int p = 0; p < 2; p++) candidate |= part_performed(i, p) && on_probe_line(i, p);
      if (!candidate) continue;
      tso_applies = m_tso[i] || tso_i;
      m_squash[i] = (hold_valid_i && !precedes(id_of(i), hold_lq_id_i)) ||
          (tso_applies ? older_open[i] : older_open_line[i]);
      if (tracing())
        $display(
            "lq ref: cycle %0d probe of line %h, candidate %h squash %0b (hold %0b %h, tso %0b, older open %0b, on the line %0b)",
            cycle,
            probe_line_i,
            id_of(
                i
            ),
            m_squash[i],
            hold_valid_i,
            hold_lq_id_i,
            tso_applies,
            older_open[i],
            older_open_line[i]
        );
      if (m_squash[i] && (m_fault[i][0] || m_fault[i][1] || m_fail_seen[i])) squash_halted_o++;
    end
  endfunction

  task automatic check_and_step();
    int cnt;
    bit exp_ok;
    bit offer_valid[SLICES];
    int offer_entry[SLICES];
    int offer_part[SLICES];
    bit offer_ret[SLICES];
    bit clear_pending[N];
    bit new_viol[N];
    bit any_viol;
    bit start_halted[N];
    bit new_exc[N];
    logic [4:0] new_cause[N];
    bit new_part[N];
    bit start_settled[N];
    bit check_hit[N][2];
    bit miss_fail[N][2];
    bit answer_failed[N];
    pstate_e miss_state[N][2];
    bit miss_woken[N][2];
    bit fast_due[N];
    int check_bank[N][2];
    bit next_follow[SLICES];
    bit squash_now[N];
    lq_id_t ready_head;

    m_order_head = m_head;

    // Dispatch readiness and identifiers
    // Entries retired in the cycle before count as free one cycle later
    if (dispatch_ready_i !== (m_active && (N - m_ready_count >= 4)))
      fail($sformatf("dispatch_ready %0b, model count %0d", dispatch_ready_i, m_ready_count));
    cnt = 0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_lq_id_i[k] !== add_id(m_tail, cnt))
        fail($sformatf("slot %0d lq id %h, expected %h", k, dispatch_lq_id_i[k], add_id(m_tail, cnt)
             ));
      if (dispatch_i.slot[k].valid && dispatch_i.slot[k].op inside {MEM_LOAD, MEM_LR, MEM_AMO})
        cnt++;
    end

    // Load data release
    for (int b = 0; b < SLICES; b++) begin
      exp_ok = 0;
      if (r_valid[b]) begin
        int i;
        bit present;
        csl_e3_t e;
        e = r_e3[b];
        i = int'(e.uop.lq_id[LQ_IDX_W-1:0]);
        present = i < N && m_valid[i] && m_wrap[i] == e.uop.lq_id[LQ_ID_W-1];
        if (present && e.uop.kind == UOP_RETURN) exp_ok = 1;
        if (present && e.uop.kind == UOP_LOAD && !e.uop.split && e.tlb.hit && !e.tlb.fault &&
            !e.uop.agu_fault && e.hit && release_valid_i[b] && release_i[b])
          exp_ok = 1;

        // Data of a load that this cycle's flush removes is void either way
        if (present && flushed(e.uop.lq_id)) exp_ok = load_ok_i[b];
      end
      if (load_ok_i[b] !== exp_ok)
        fail($sformatf("bank %0d load_ok %0b, expected %0b", b, load_ok_i[b], exp_ok));
    end

    // Replay offers. The unit contract leaves the pick free, so an offer must name a part or
    // split return that waits for this bank, with the fields of its entry, within the bound below.
    for (int b = 0; b < SLICES; b++) begin
      int i, p;
      bit ret;
      csl_uop_t u;
      u = replay_uop_i[b];
      offer_valid[b] = 0;
      offer_entry[b] = 0;
      offer_part[b] = 0;
      offer_ret[b] = 0;
      if (!replay_valid_i[b]) continue;
      i   = entry_of(u.lq_id);
      ret = u.kind == UOP_RETURN;
      p   = ret ? 0 : int'(u.part);
      if (i < 0)
        fail($sformatf("bank %0d replay of lq id %h, which the LQ does not hold", b, u.lq_id));
      if (u.kind !== UOP_LOAD && !ret) fail($sformatf("bank %0d replay kind %s", b, u.kind.name()));

      // An offer of a load that this cycle's flush removes may stand or be withdrawn
      if (!flushed(u.lq_id)) begin
        if (!waits_replay(i, p, ret, b))
          fail($sformatf(
               "bank %0d offers %s part %0d of entry %0d, which waits for no slot of the bank (%s)",
               b,
               u.kind.name(),
               u.part,
               i,
               describe(
                   i
               )
               ));
        if (replay_wake_i[b] !== (!ret && m_woken[i][p]))
          fail($sformatf(
               "bank %0d replay wake %0b for entry %0d part %0d, woken by a fill %0b",
               b,
               replay_wake_i[b],
               i,
               p,
               !ret && m_woken[i][p]
               ));
      end
      if (u.size !== m_size[i] || u.is_unsigned !== m_uns[i]) fail("replay size or sign");
      if (u.sq_id !== m_sq[i] || u.skip_stb1 !== m_skip[i]) fail("replay boundary or skip");
      if (u.split !== m_split[i] || u.part !== 1'(p)) fail("replay split or part");
      if (!ret) begin
        if (u.va !== part_va(i, p))
          fail($sformatf("replay va %h, expected %h", u.va, part_va(i, p)));
        if (u.mask !== (m_split[i] ? part_mask(i, p) : part_mask(i, 0))) fail("replay mask");
      end else if (u.data !== assembled(i)) begin
        fail($sformatf("return data %h, expected %h", u.data, assembled(i)));
      end
      offer_valid[b] = 1;
      offer_entry[b] = i;
      offer_part[b]  = p;
      offer_ret[b]   = ret;
    end

    // Replay bound. A part whose event came in cycle e reaches E2 by e + 7 + n, so it is granted
    // by e + 6 + n. Here n counts the cycles in which the bank refused the LQ port and the
    // grants to woken parts, to older loads, to the load itself and to loads that this
    // cycle's flush removes, and five cycles for each older load that halted while waiting.
    for (int i = 0; i < N; i++) begin
      for (int slot = 0; slot < 3; slot++) begin
        int b;
        bit granted;
        if (!w_on[i][slot]) continue;
        b = slot_bank(i, slot);
        granted = offer_valid[b] && replay_ready_i[b] && offer_entry[b] == i &&
            offer_ret[b] == (slot == 2) && (slot == 2 || offer_part[b] == slot);
        if (granted) continue;
        if (cycle > w_since[i][slot] + ReplayGrantLatency + w_lost[i][slot])
          fail($sformatf(
               "entry %0d %s not granted %0d cycles after its event, %0d slots counted",
               i,
               slot == 2 ? "return" : $sformatf(
                   "part %0d", slot
               ),
               cycle - w_since[i][slot],
               w_lost[i][slot]
               ));
        if (replay_valid_i[b] && !replay_ready_i[b]) begin
          w_lost[i][slot]++;
        end else if (offer_valid[b] && replay_ready_i[b]) begin
          int g;
          g = offer_entry[b];
          if (replay_wake_i[b] || g == i || precedes(id_of(g), id_of(i)) || flushed(id_of(g)))
            w_lost[i][slot]++;
        end
      end
    end

    // Check results of cycle 6, and the loads they complete at once. The
    // result of an access that missed the cache counts only when it fails,
    // because the part waits on and its replay is checked again.
    for (int i = 0; i < N; i++) begin
      check_hit[i][0] = 0;
      check_hit[i][1] = 0;
      miss_fail[i][0] = 0;
      miss_fail[i][1] = 0;
      fast_due[i] = 0;
    end
    for (int b = 0; b < SLICES; b++) begin
      int i, p;
      if (!f_valid[b][1]) continue;
      if (!check_rsp_valid_i[b] || check_rsp_i[b].lq_id !== f_id[b][1])
        fail($sformatf("bank %0d check result missing for lq id %h", b, f_id[b][1]));
      i = int'(f_id[b][1][LQ_IDX_W-1:0]);
      p = f_part[b][1];
      if (!f_hit[b][1]) begin
        if (!(m_valid[i] && m_wrap[i] == f_id[b][1][LQ_ID_W-1] && !m_halted[i]) ||
            check_rsp_i[b].pass || check_rsp_i[b].wait_store)
          continue;
        if (flushed(f_id[b][1])) begin
          fail_flushed_o++;
          continue;
        end
        miss_fail[i][p]  = 1;
        miss_state[i][p] = m_state[i][p];
        miss_woken[i][p] = m_woken[i][p];
        check_bank[i][p] = b;
        continue;
      end
      if (!(m_valid[i] && m_wrap[i] == f_id[b][1][LQ_ID_W-1] && !m_halted[i] &&
            m_state[i][p] == S_CHECK))
        continue;
      // A pass completes the load even when the flush of this cycle removes it,
      // because the completion slots never look at that flush
      if (check_rsp_i[b].pass && !m_split[i]) fast_due[i] = 1;
      if (flushed(f_id[b][1])) begin
        if (!check_rsp_i[b].pass && !check_rsp_i[b].wait_store) fail_flushed_o++;
        continue;
      end
      check_hit[i][p]  = 1;
      check_bank[i][p] = b;
    end

    // Completions
    for (int i = 0; i < N; i++) clear_pending[i] = 0;
    for (int k = 0; k < SLICES; k++) begin
      if (complete_i[k].valid) begin
        int hits, i_hit;
        hits  = 0;
        i_hit = 0;
        for (int i = 0; i < N; i++) begin
          if (m_valid[i] && (m_pending[i] || fast_due[i]) && !clear_pending[i] &&
              m_rob[i] == complete_i[k].rob_id) begin
            hits++;
            i_hit = i;
          end
        end
        if (hits != 1)
          fail($sformatf("completion of rob %0d matches %0d entries", complete_i[k].rob_id, hits));
        if (complete_i[k].exception !== m_exc[i_hit])
          fail($sformatf("completion exception of entry %0d", i_hit));
        if (m_exc[i_hit]) exceptions_o++;
        if (m_exc[i_hit] && (complete_i[k].cause !== m_cause[i_hit] ||
                             complete_i[k].tval !== part_va(
                i_hit, m_exc_part[i_hit]
            )))
          fail($sformatf(
               "completion cause %0d tval %h, expected %0d %h",
               complete_i[k].cause,
               complete_i[k].tval,
               m_cause[i_hit],
               part_va(
                   i_hit, m_exc_part[i_hit]
               )
               ));
        if (m_exc[i_hit] && m_exc_part[i_hit]) split_faults_o++;
        if (!m_exc[i_hit] && !fast_due[i_hit] &&
            !(m_state[i_hit][0] == S_DONE && m_state[i_hit][1] == S_DONE))
          fail("completion before the check");
        if (fast_due[i_hit] && complete_i[k].exception !== 1'b0)
          fail("completion from the check with an exception");
        clear_pending[i_hit] = 1;
        completions_o++;
        if (flushed(id_of(i_hit))) flushed_completions_o++;
      end
    end
    for (int i = 0; i < N; i++) begin
      if (fast_due[i] && !clear_pending[i])
        fail($sformatf("entry %0d passed its check but did not complete in cycle 6", i));
    end

    // Redispatch port and events. A request for a load that this cycle's flush
    // removes may be withdrawn in this cycle already.
    // A request names a load with a cause and its own fields. A waiting request may only be
    // replaced by one for an older load.
    if (redispatch_valid_i) begin
      int r;
      r = entry_of(redispatch_i.lq_id);
      if (r < 0)
        fail($sformatf("redispatch names lq id %h, which the LQ does not hold", redispatch_i.lq_id
             ));
      if (!has_cause(r)) fail($sformatf("redispatch names entry %0d, which has no cause", r));
      if (redispatch_i.rob_id !== m_rob[r] || redispatch_i.sq_id !== m_sq[r])
        fail($sformatf(
             "redispatch rob %0d sq %h, entry %0d has rob %0d sq %h",
             redispatch_i.rob_id,
             redispatch_i.sq_id,
             r,
             m_rob[r],
             m_sq[r]
             ));
      if (redispatch_i.skip_stb1 ? !m_fail[r] : !m_viol[r])
        fail($sformatf(
             "redispatch skip_stb1 %0b for entry %0d, failed check %0b, violation %0b",
             redispatch_i.skip_stb1,
             r,
             m_fail[r],
             m_viol[r]
             ));
      if (d_wait && redispatch_i.lq_id != d_wait_id && !precedes(redispatch_i.lq_id, d_wait_id))
        fail($sformatf(
             "waiting request for lq id %h replaced by one for younger lq id %h",
             d_wait_id,
             redispatch_i.lq_id
             ));
    end

    // A register left free at the end of the last cycle was loaded with the oldest cause, leaving
    // out loads that the flush owed for a taken request will remove
    if (d_free) begin
      int oldest;
      oldest = -1;
      for (int k = 0; k < m_count && oldest < 0; k++) begin
        int i;
        i = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
        if (has_cause(i) && (!m_owed || precedes(id_of(i), m_owed_id))) oldest = i;
      end
      if (oldest >= 0 && !(redispatch_valid_i && redispatch_i.lq_id == id_of(oldest)))
        fail($sformatf(
             "redispatch valid %0b lq id %h, the oldest cause is entry %0d (%s)",
             redispatch_valid_i,
             redispatch_i.lq_id,
             oldest,
             describe(
                 oldest
             )
             ));
      if (oldest < 0 && !m_owed && redispatch_valid_i) fail("redispatch request without a cause");
    end

    // Count the store ordering violations of the last cycle from now on
    for (int i = 0; i < N; i++) begin
      if (m_viol_next[i] && m_valid[i]) m_viol[i] = 1;
      m_viol_next[i] = 0;
    end

    // Hold the port for a squashed load until the core takes a request for it
    // or an older load, except while the core owes a flush
    if (!flush_valid_i && !m_owed && !redispatch_valid_i) begin
      for (int i = 0; i < N; i++) begin
        if (m_valid[i] && m_watch[i])
          fail($sformatf("redispatch port idle while squashed entry %0d waits", i));
      end
    end
    if (ev_order_violation_i !== m_ev_order) fail("order violation event");
    if (ev_redispatch_i !== (redispatch_valid_i && redispatch_ready_i)) fail("redispatch event");

    // Snapshot state that this cycle reads
    for (int i = 0; i < N; i++) begin
      start_halted[i] = m_halted[i];
      new_exc[i] = 0;
      new_cause[i] = '0;
      new_part[i] = 0;
      start_settled[i] = m_state[i][0] inside {S_DONE, S_CHECK};
      answer_failed[i] = 0;
      new_viol[i] = 0;
    end

    // Squashes of the probe judged last cycle, except for loads that retire now
    for (int i = 0; i < N; i++) begin
      squash_now[i] = m_squash[i] && m_valid[i] && !retiring(id_of(i));
      if (squash_now[i] && !flushed(id_of(i))) m_watch[i] = 1;
      if (squash_now[i]) squashes_o++;
      if (m_squash[i] && m_valid[i] && retiring(id_of(i))) squashes_retired_o++;
      m_squash[i] = 0;
    end
    if (probe_valid_i) record_probe();

    // Completion sent
    for (int i = 0; i < N; i++) begin
      if (clear_pending[i]) begin
        m_pending[i]   = 0;
        m_completed[i] = 1;
      end
    end

    // Ordering search of stores registered last cycle
    any_viol = 0;
    for (int s = 0; s < SLICES; s++) begin
      csl_e3_t st;
      st = r_e3[s];
      if (!(r_valid[s] && st.uop.kind == UOP_STORE && st.tlb.hit && !st.tlb.fault && !st.uop.agu_fault))
        continue;
      for (int i = 0; i < N; i++) begin
        if (!m_valid[i] || m_amo[i] || m_halted[i] || precedes(id_of(i), st.uop.lq_id)) continue;
        for (int p = 0; p < 2; p++) begin
          if (!(m_state[i][p] inside {S_DONE, S_CHECK}) || (p == 1 && !m_split[i])) continue;
          if (m_gran[i][p] == st.tlb.pa[PA_W-1:3] && (m_mask[i][p] & st.uop.mask) != 0)
            new_viol[i] = 1;
        end
      end
      for (int b = 0; b < SLICES; b++) begin
        csl_e3_t ld;
        int i;
        ld = r_e3[b];
        i  = int'(ld.uop.lq_id[LQ_IDX_W-1:0]);
        if (!(r_valid[b] && ld.uop.kind == UOP_LOAD && i < N && m_valid[i] && !m_halted[i] &&
              m_wrap[i] == ld.uop.lq_id[LQ_ID_W-1] && !flushed(
                ld.uop.lq_id
            )))
          continue;
        if (!(ld.tlb.hit && !ld.tlb.fault && !ld.uop.agu_fault && ld.hit)) continue;
        if (precedes(ld.uop.lq_id, st.uop.lq_id)) continue;
        if (ld.tlb.pa[PA_W-1:3] == st.tlb.pa[PA_W-1:3] && (ld.uop.mask & st.uop.mask) != 0) begin
          new_viol[i] = 1;
          same_cycle_o++;
        end
      end
    end
    for (int i = 0; i < N; i++) any_viol |= new_viol[i];
    if (any_viol) violations_o++;

    // Wake waiting parts
    for (int i = 0; i < N; i++) begin
      if (!m_valid[i]) continue;
      for (int p = 0; p < 2; p++) begin
        case (m_state[i][p])
          S_FILL: begin
            for (int k = 0; k < SLICES; k++) begin
              if (wake_valid_i[k] && int'(wake_i[k].mshr_id) == m_tag[i][p]) begin
                if (wake_i[k].error) begin
                  if (!new_exc[i] || (new_part[i] && p == 0)) begin
                    new_cause[i] = CauseLoadAccess;
                    new_part[i]  = 1'(p);
                  end
                  new_exc[i] = 1;
                  m_fault[i][p] = 1;
                end else begin
                  m_state[i][p] = S_READY;
                  m_woken[i][p] = 1;
                end
              end
            end
          end
          S_MSHR:  if (mshr_freed_i) m_state[i][p] = S_READY;
          S_WALK: begin
            if (walk_done_valid_i && int'(walk_done_id_i) == m_tag[i][p]) begin
              if (walk_done_fault_i || walk_done_access_i) begin
                if (!new_exc[i] || (new_part[i] && p == 0)) begin
                  new_cause[i] = walk_done_access_i ? CauseLoadAccess : CauseLoadPage;
                  new_part[i]  = 1'(p);
                end
                new_exc[i] = 1;
                m_fault[i][p] = 1;
              end else begin
                m_state[i][p] = S_READY;
              end
            end
          end
          S_STORE: if (sq_older(sq_id_t'(m_tag[i][p]), visible_sq_id_i)) m_state[i][p] = S_READY;
          default: ;
        endcase
      end
    end

    // Replay grants
    for (int b = 0; b < SLICES; b++) begin
      if (offer_valid[b] && replay_ready_i[b]) begin
        int e;
        e = offer_entry[b];
        replays_o++;
        if (offer_ret[b]) begin
          m_ret_sent[e] = 1;
        end else begin
          m_state[e][offer_part[b]] = S_PIPE;
          m_woken[e][offer_part[b]] = 0;
        end
      end
    end

    if (tracing()) begin
      for (int b = 0; b < SLICES; b++) begin
        if (r_valid[b])
          $display(
              "lq ref: cycle %0d bank %0d result %s lq %h sq %h part %0d tlb hit %0b fault %0b hit %0b line %h",
              cycle,
              b,
              r_e3[b].uop.kind.name(),
              r_e3[b].uop.lq_id,
              r_e3[b].uop.sq_id,
              r_e3[b].uop.part,
              r_e3[b].tlb.hit,
              r_e3[b].tlb.fault,
              r_e3[b].hit,
              r_e3[b].tlb.pa[PA_W-1:LINE_OFFSET_W]
          );
        if (check_rsp_valid_i[b])
          $display(
              "lq ref: cycle %0d bank %0d check lq %h pass %0b wait %0b",
              cycle,
              b,
              check_rsp_i[b].lq_id,
              check_rsp_i[b].pass,
              check_rsp_i[b].wait_store
          );
        if (replay_valid_i[b] && replay_ready_i[b])
          $display(
              "lq ref: cycle %0d bank %0d replay granted lq %h part %0d",
              cycle,
              b,
              replay_uop_i[b].lq_id,
              replay_uop_i[b].part
          );
      end
      if (redispatch_valid_i)
        $display(
            "lq ref: cycle %0d redispatch lq %h ready %0b",
            cycle,
            redispatch_i.lq_id,
            redispatch_ready_i
        );
      if (flush_valid_i) $display("lq ref: cycle %0d flush to lq %h", cycle, flush_i.lq_id);
      if (commit_loads_i != 0) $display("lq ref: cycle %0d retire %0d", cycle, commit_loads_i);
      if (hold_valid_i) $display("lq ref: cycle %0d hold from %h", cycle, hold_lq_id_i);
    end

    // Slice results of cycle 4
    for (int b = 0; b < SLICES; b++) next_follow[b] = 0;
    for (int b = 0; b < SLICES; b++) begin
      csl_e3_t e;
      int i, p;
      bit fault, walk_woken, walk_fault, walk_access;
      pstate_e next;
      e = r_e3[b];
      i = int'(e.uop.lq_id[LQ_IDX_W-1:0]);
      p = int'(e.uop.part);
      if (!r_valid[b] || e.uop.kind == UOP_STORE) continue;
      if (!(i < N && m_valid[i] && m_wrap[i] == e.uop.lq_id[LQ_ID_W-1] && !flushed(
              e.uop.lq_id
          ) && !start_halted[i]))
        continue;
      if (e.uop.kind == UOP_RETURN) begin
        begin
          if (m_completed[i]) fail($sformatf("entry %0d completes twice", i));
          m_pending[i] = 1;
        end
        returns_o++;
        continue;
      end
      if (e.uop.split !== is_split(i))
        fail($sformatf("entry %0d split flag disagrees with its address", i));
      m_sq[i] = e.uop.sq_id;
      m_skip[i] = e.uop.skip_stb1;
      m_split[i] = e.uop.split;
      m_gran[i][p] = e.tlb.pa[PA_W-1:3];
      m_mask[i][p] = e.uop.mask;
      m_known[i][p] = e.tlb.hit && !e.tlb.fault && !e.uop.agu_fault;
      fault = e.tlb.fault || e.uop.agu_fault;
      walk_woken = r_walk_seen[b] || (walk_done_valid_i && walk_done_id_i == e.tlb.walk_id);
      walk_fault = r_walk_seen[b] ? r_walk_fault[b] : walk_done_fault_i;
      walk_access = r_walk_seen[b] ? r_walk_access[b] : walk_done_access_i;
      next = S_DONE;
      if (fault) begin
        if (!new_exc[i] || (new_part[i] && p == 0)) begin
          new_cause[i] = e.tlb.fault ? e.tlb.cause : CauseLoadPage;
          new_part[i]  = 1'(p);
        end
        new_exc[i] = 1;
        m_fault[i][p] = 1;
      end else if (!e.tlb.hit) begin
        if (!walk_woken) begin
          next = S_WALK;
          m_tag[i][p] = int'(e.tlb.walk_id);
        end else if (walk_fault || walk_access) begin
          if (!new_exc[i] || (new_part[i] && p == 0)) begin
            new_cause[i] = walk_access ? CauseLoadAccess : CauseLoadPage;
            new_part[i]  = 1'(p);
          end
          new_exc[i] = 1;
          m_fault[i][p] = 1;
        end else begin
          next = S_READY;
        end
      end else if (!e.hit) begin
        // STB2 checks the access all the same
        next = S_READY;
        next_follow[b] = 1;
        if (!miss_rsp_valid_i[b]) fail("missing miss answer");
        case (miss_rsp_i[b].status)
          MISS_ALLOCATED, MISS_MERGED: begin
            next = S_FILL;
            m_tag[i][p] = int'(miss_rsp_i[b].mshr_id);
          end
          MISS_FULL: if (!mshr_freed_i) next = S_MSHR;
          default:   ;
        endcase
      end else begin
        // The STB2 check decides two cycles later
        next = S_CHECK;
        next_follow[b] = 1;
        if (e.uop.split) m_raw[i][p] = e4_i[b].raw;
      end
      m_state[i][p] = next;
      if (!e.uop.split) m_state[i][1] = S_DONE;
    end

    // Count the meetings of failed checks with each other and with the causes
    // already held or formed by a squash in this cycle
    begin
      int failing, oldest_fail;
      bit cause_before, cause_after, squash_other;
      failing = 0;
      oldest_fail = -1;
      for (int i = 0; i < N; i++) begin
        int fails;
        fails = 0;
        for (int p = 0; p < 2; p++) begin
          if ((check_hit[i][p] && !check_rsp_i[check_bank[i][p]].pass &&
               !check_rsp_i[check_bank[i][p]].wait_store) || miss_fail[i][p])
            fails++;
        end
        if (fails == 0) continue;
        if (fails == 2) fail_both_parts_o++;
        failing++;
        if (oldest_fail < 0 || precedes(id_of(i), id_of(oldest_fail))) oldest_fail = i;
      end
      cause_before = 0;
      cause_after  = 0;
      squash_other = 0;
      if (oldest_fail >= 0) begin
        for (int i = 0; i < N; i++) begin
          if (i == oldest_fail || !(has_cause(i) || squash_now[i])) continue;
          if (precedes(id_of(i), id_of(oldest_fail))) cause_before = 1;
          else cause_after = 1;
          if (squash_now[i]) squash_other = 1;
        end
      end
      // Every cause of the cycle removed by its flush, which voids the take
      if (flush_valid_i) begin
        bit removed, kept;
        removed = 0;
        kept = 0;
        for (int i = 0; i < N; i++) begin
          if (!(has_cause(i) || squash_now[i])) continue;
          if (flushed(id_of(i))) removed = 1;
          else kept = 1;
        end
        if (removed && !kept) causes_flushed_o++;
      end
      if (failing > 1) fail_pair_o++;
      if (cause_before) fail_behind_cause_o++;
      if (cause_after) fail_ahead_cause_o++;
      if (squash_other) fail_squash_o++;
    end

    // Apply the check results, both parts of a split load in one cycle too
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < 2; p++) begin
        int b;
        if (!check_hit[i][p]) continue;
        b = check_bank[i][p];
        if (check_rsp_i[b].pass) begin
          m_state[i][p] = S_DONE;
        end else if (check_rsp_i[b].wait_store) begin
          if (sq_older(check_rsp_i[b].wait_sq_id, visible_sq_id_i)) begin
            m_state[i][p] = S_READY;
          end else begin
            m_state[i][p] = S_STORE;
            m_tag[i][p]   = int'(check_rsp_i[b].wait_sq_id);
          end
        end else begin
          if (m_skip[i]) fail($sformatf("entry %0d with skip_stb1 failed its check", i));
          m_fail[i] = 1;
          m_fail_seen[i] = 1;
          m_failed[i][p] = 1;
          m_halted[i] = 1;
          answer_failed[i] = 1;
        end
      end
    end

    // A failed check of an access that missed halts the load like any other
    // failure, whatever its part waits for. A wake-up, grant or fault of the
    // part in this cycle still applies, and the halt keeps the part from
    // replaying or completing.
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < 2; p++) begin
        if (!miss_fail[i][p]) continue;
        if (m_skip[i]) fail($sformatf("entry %0d with skip_stb1 failed its check", i));
        m_fail[i] = 1;
        m_fail_seen[i] = 1;
        m_halted[i] = 1;
        answer_failed[i] = 1;
        miss_fails_o++;
        if ((miss_state[i][p] == S_READY && miss_woken[i][p]) ||
            (miss_state[i][p] == S_FILL && m_state[i][p] == S_READY))
          miss_fail_woken_o++;
        if (miss_state[i][p] == S_READY && m_state[i][p] == S_PIPE) miss_fail_granted_o++;
        if (new_exc[i] || m_held[i]) miss_fail_fault_o++;
      end
    end

    // First fault completes the load. When the second part faults first, the
    // first part may still fault and is then the one reported, so the fault
    // is held for at least a cycle and until the first part has read the bank.
    // A failed answer of the same cycle wins over a new or held fault. The
    // load is then requested and never completes, and it meets the fault
    // again after its redispatch.
    for (int i = 0; i < N; i++) begin
      bit takes_fault;
      takes_fault = !start_halted[i] && !answer_failed[i];
      if (!start_halted[i] && answer_failed[i] && (new_exc[i] || (m_held[i] && start_settled[i])))
        fail_fault_o++;
      if (new_exc[i] && takes_fault && new_part[i]) begin
        m_held[i] = 1;
        m_cause[i] = new_cause[i];
        m_exc_part[i] = 1;
        m_state[i][1] = S_IDLE;
      end else if ((new_exc[i] || (m_held[i] && start_settled[i])) && takes_fault) begin
        if (new_exc[i]) begin
          m_cause[i] = new_cause[i];
          m_exc_part[i] = new_part[i];
        end
        m_held[i] = 0;
        m_exc[i] = 1;
        m_halted[i] = 1;
        begin
          if (m_completed[i]) fail($sformatf("entry %0d completes twice", i));
          m_pending[i] = 1;
        end
      end
      if (squash_now[i] && m_valid[i]) m_viol[i] = 1;
      if (new_viol[i] && m_valid[i]) m_viol_next[i] = 1;
    end

    // Redispatch requests taken or dropped in this cycle
    if (m_owed && flushed(m_owed_id)) m_owed = 0;
    if (redispatch_valid_i && redispatch_ready_i) begin
      int r;
      r = entry_of(redispatch_i.lq_id);
      if (!flushed(redispatch_i.lq_id)) begin
        for (int i = 0; i < N; i++) begin
          if (!precedes(id_of(i), redispatch_i.lq_id)) m_watch[i] = 0;
        end
        if (!m_owed || precedes(redispatch_i.lq_id, m_owed_id)) m_owed_id = redispatch_i.lq_id;
        m_owed = 1;
        m_viol[r] = 0;
        m_viol_next[r] = 0;
        m_fail[r] = 0;
      end
      redispatches_o++;
    end
    d_wait = redispatch_valid_i && !redispatch_ready_i && !flushed(redispatch_i.lq_id);
    d_wait_id = redispatch_i.lq_id;
    d_free = !d_wait;

    // Retire
    ready_head = m_head;
    for (int j = 0; j < int'(commit_loads_i); j++) begin
      int i;
      i = int'(add_id(m_head, j) & lq_id_t'(LQ_IDX_W'('1)));
      if (!m_valid[i] || !m_completed[i])
        fail($sformatf("retire of entry %0d before it completed", i));
      m_valid[i] = 0;
    end
    m_head = add_id(m_head, int'(commit_loads_i));

    // Flush
    if (flush_valid_i) begin
      flushes_o++;
      for (int i = 0; i < N; i++) begin
        if (m_valid[i] && !precedes(id_of(i), flush_i.lq_id)) m_valid[i] = 0;
      end
      m_tail = flush_i.lq_id;
    end

    // Allocate
    if (dispatch_valid_i && dispatch_ready_i) begin
      if (flush_valid_i) fail("dispatch in a flush cycle");
      cnt = 0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dispatch_i.slot[k].valid && dispatch_i.slot[k].op inside {MEM_LOAD, MEM_LR, MEM_AMO}) begin
          lq_id_t id;
          int i;
          id = add_id(m_tail, cnt);
          i  = int'(id[LQ_IDX_W-1:0]);
          if (m_valid[i]) fail("allocation of a live entry");
          m_valid[i] = 1;
          m_wrap[i]  = id[LQ_ID_W-1];
          m_amo[i]   = dispatch_i.slot[k].op == MEM_AMO;
          m_rob[i]   = dispatch_i.slot[k].rob_id;
          m_size[i]  = dispatch_i.slot[k].size;
          m_uns[i]   = dispatch_i.slot[k].is_unsigned;
          m_addr[i]  = note_addr_i[k];
          if (!note_valid_i[k] && !m_amo[i]) fail("testbench gave no address for a load");
          m_split[i] = 0;
          m_state[i][0] = S_IDLE;
          m_state[i][1] = S_IDLE;
          m_woken[i][0] = 0;
          m_woken[i][1] = 0;
          m_ret_sent[i] = 0;
          m_pending[i] = 0;
          m_completed[i] = m_amo[i];
          m_exc[i] = 0;
          m_exc_part[i] = 0;
          m_held[i] = 0;
          m_halted[i] = 0;
          m_viol[i] = 0;
          m_viol_next[i] = 0;
          m_fail[i] = 0;
          m_busy[i] = 0;
          m_tso[i] = tso_i;
          m_known[i][0] = 0;
          m_known[i][1] = 0;
          m_fault[i] = '{0, 0};
          m_failed[i] = '{0, 0};
          m_fail_seen[i] = 0;
          m_watch[i] = 0;
          m_squash[i] = 0;
          cnt++;
        end
      end
      begin
        lq_id_t next_tail;
        next_tail = add_id(m_tail, cnt);
        if (next_tail[LQ_ID_W-1] != m_tail[LQ_ID_W-1]) wraps_o++;
        m_tail = next_tail;
      end
    end
    m_count = distance(m_head, m_tail);
    m_ready_count = distance(ready_head, m_tail);
    if (m_count > N) fail("occupancy above the depth");
    m_active   = 1;
    m_ev_order = any_viol;

    // Follow the parts under check, dropping those that the flush removes
    for (int b = 0; b < SLICES; b++) begin
      f_valid[b][1] = f_valid[b][0] && !flushed(f_id[b][0]);
      f_hit[b][1] = f_hit[b][0];
      f_id[b][1] = f_id[b][0];
      f_part[b][1] = f_part[b][0];
      f_valid[b][0] = next_follow[b] && !flushed(r_e3[b].uop.lq_id);
      f_hit[b][0] = r_e3[b].hit;
      f_id[b][0] = r_e3[b].uop.lq_id;
      f_part[b][0] = int'(r_e3[b].uop.part);
    end

    // Register this cycle's slice results
    for (int b = 0; b < SLICES; b++) begin
      bit kill;
      kill = (e3_i[b].uop.kind == UOP_STORE) ? store_flushed(e3_i[b].uop.sq_id) :
          flushed(e3_i[b].uop.lq_id);
      r_valid[b] = e3_i[b].valid && !kill;
      r_e3[b] = e3_i[b];
      r_walk_seen[b] = walk_done_valid_i && walk_done_id_i == e3_i[b].tlb.walk_id;
      r_walk_fault[b] = walk_done_fault_i;
      r_walk_access[b] = walk_done_access_i;
    end

    // Time from the last awaited event to completion
    for (int i = 0; i < N; i++) begin
      bit waiting;
      waiting = 0;
      for (int p = 0; p < 2; p++)
      waiting |= m_state[i][p] inside {S_IDLE, S_FILL, S_MSHR, S_WALK, S_STORE};
      if (m_valid[i] && !m_amo[i] && !m_completed[i] && (m_pending[i] || (!m_halted[i] && !waiting))) begin
        m_busy[i]++;
        if (m_busy[i] > max_busy_o) max_busy_o = m_busy[i];
        if (m_busy[i] > ReplayBound) fail($sformatf("entry %0d exceeded the replay bound", i));
      end else begin
        m_busy[i] = 0;
      end
    end

    // An older load that halts while it waits costs the loads behind it on its bank five cycles
    for (int h = 0; h < N; h++) begin
      if (start_halted[h] || !m_halted[h]) continue;
      for (int slot = 0; slot < 3; slot++) begin
        if (!w_on[h][slot]) continue;
        for (int i = 0; i < N; i++) begin
          for (int other = 0; other < 3; other++) begin
            if (w_on[i][other] && i != h && precedes(
                    id_of(h), id_of(i)
                ) && slot_bank(
                    i, other
                ) == slot_bank(
                    h, slot
                ))
              w_lost[i][other] += 5;
          end
        end
      end
    end

    // Replay waits that start with this cycle's events
    for (int i = 0; i < N; i++) begin
      for (int slot = 0; slot < 3; slot++) begin
        bit now;
        now = waits_replay(i, slot == 2 ? 0 : slot, slot == 2, slot_bank(i, slot));
        if (now && !w_on[i][slot]) begin
          w_since[i][slot] = cycle;
          w_lost[i][slot]  = 0;
        end
        w_on[i][slot] = now;
      end
    end
  endtask

endmodule
