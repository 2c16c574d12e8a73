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
    output int unsigned returns_o,
    output int unsigned violations_o,
    output int unsigned redispatches_o,
    output int unsigned replays_o,
    output int unsigned same_cycle_o,
    output int unsigned exceptions_o,
    output int unsigned flushes_o,
    output int unsigned wraps_o,
    output int unsigned squashes_o,
    output int unsigned squashes_retired_o,
    output int unsigned squash_halted_o
);

  localparam int N = Cfg.lq_entries;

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
  bit                     m_valid        [     N];
  bit                     m_wrap         [     N];
  bit                     m_amo          [     N];
  rob_id_t                m_rob          [     N];
  mem_size_e              m_size         [     N];
  bit                     m_uns          [     N];
  va_t                    m_addr         [     N];
  bit                     m_split        [     N];
  pstate_e                m_state        [     N] [2];
  int                     m_tag          [     N] [2];
  bit                     m_woken        [     N] [2];
  logic            [63:0] m_raw          [     N] [2];
  logic            [52:0] m_gran         [     N] [2];
  logic            [ 7:0] m_mask         [     N] [2];
  sq_id_t                 m_sq           [     N];
  bit                     m_skip         [     N];
  bit                     m_ret_sent     [     N];
  bit                     m_pending      [     N];
  bit                     m_completed    [     N];
  bit                     m_exc          [     N];
  logic            [ 4:0] m_cause        [     N];
  bit                     m_halted       [     N];
  bit                     m_tso          [     N];
  bit                     m_known        [     N] [2];
  bit                     m_fault        [     N] [2];
  bit                     m_failed       [     N] [2];
  bit                     m_fail_seen    [     N];
  bit                     m_watch        [     N];
  bit                     m_squash       [     N];
  bit                     m_viol         [     N];
  bit                     m_fail         [     N];
  int unsigned            m_busy         [     N];

  lq_id_t                 m_head;
  lq_id_t                 m_order_head;
  lq_id_t                 m_tail;
  int                     m_count;
  int                     m_ready_count;
  bit                     m_active;
  bit                     m_last_valid;
  lq_id_t                 m_last;
  bit                     m_held;
  csl_redispatch_t        m_held_payload;
  bit                     m_ev_order;
  bit                     m_owed;
  lq_id_t                 m_owed_id;

  // Slice results registered for cycle 4
  bit                     r_valid        [SLICES];
  csl_e3_t                r_e3           [SLICES];
  bit                     r_walk_seen    [SLICES];
  bit                     r_walk_fault   [SLICES];
  bit                     r_walk_access  [SLICES];

  // Replay picks made last cycle, offered in this one
  bit                     p_valid        [SLICES];
  int                     p_entry        [SLICES];
  int                     p_part         [SLICES];
  bit                     p_ret          [SLICES];
  bit                     p_woken        [SLICES];

  // Parts waiting for their check result, one and two cycles after cycle 4
  bit                     f_valid        [SLICES] [2];
  lq_id_t                 f_id           [SLICES] [2];
  int                     f_part         [SLICES] [2];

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
        "entry %0d id %h valid %0b amo %0b split %0b halted %0b fail %0b viol %0b tso %0b", i,
        id_of(i), m_valid[i], m_amo[i], m_split[i], m_halted[i], m_fail_seen[i], m_viol[i],
        m_tso[i]);
    for (int p = 0; p < 2; p++) begin
      text = {
        text,
        $sformatf(
            ", part %0d %s line %h known %0b fault %0b failed %0b", p, m_state[i][p].name(),
            m_gran[i][p][PA_W-4:LINE_OFFSET_W-3], m_known[i][p], m_fault[i][p], m_failed[i][p])
      };
    end
    return text;
  endfunction

  function automatic bit tracing();
    return cycle >= trace_from;
  endfunction

  function automatic void fail(string what);
    $display("lq ref: head %h tail %h, last request %0b %h, owed %0b %h", m_head, m_tail,
             m_last_valid, m_last, m_owed, m_owed_id);
    if (redispatch_valid_i) begin
      $display("lq ref: the LQ names lq id %h rob %0d skip %0b", redispatch_i.lq_id,
               redispatch_i.rob_id, redispatch_i.skip_stb1);
      $display("lq ref: %s", describe(int'(redispatch_i.lq_id[LQ_IDX_W-1:0])));
    end
    if (m_held) $display("lq ref: model holds %s", describe(int'(m_held_payload.lq_id[LQ_IDX_W-1:0])));
    $fatal(1, "lq ref: cycle %0d: %s", cycle, what);
  endfunction

  // Replay pick of one bank, leaving out a part granted in this cycle
  function automatic void expected_offer(int bank, bit skip_valid, int skip_entry, int skip_part,
                                         bit skip_ret, output bit valid, output int entry,
                                         output int part, output bit ret, output bit woken);
    bit found_woken;
    bit found_other;
    int woken_entry, woken_part, other_entry, other_part;
    bit other_ret;
    found_woken = 0;
    found_other = 0;
    woken_entry = 0;
    woken_part  = 0;
    other_entry = 0;
    other_part  = 0;
    other_ret   = 0;
    for (int k = 0; k < m_count; k++) begin
      int i;
      i = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
      if (!m_valid[i] || m_halted[i]) continue;
      for (int p = 0; p < 2; p++) begin
        if (m_state[i][p] != S_READY || bank_of(part_va(i, p), Cfg.banks) != SLICE_W'(bank))
          continue;
        if (skip_valid && !skip_ret && skip_entry == i && skip_part == p) continue;
        if (m_woken[i][p]) begin
          if (!found_woken) begin
            found_woken = 1;
            woken_entry = i;
            woken_part  = p;
          end
        end else if (!found_other) begin
          found_other = 1;
          other_entry = i;
          other_part  = p;
          other_ret   = 0;
        end
      end
      if (!found_other && !(skip_valid && skip_ret && skip_entry == i) && m_split[i] &&
          !m_ret_sent[i] && m_state[i][0] == S_DONE &&
          m_state[i][1] == S_DONE && bank_of(
              m_addr[i], Cfg.banks
          ) == SLICE_W'(bank)) begin
        found_other = 1;
        other_entry = i;
        other_part  = 0;
        other_ret   = 1;
      end
    end
    woken = found_woken;
    valid = found_woken || found_other;
    entry = found_woken ? woken_entry : other_entry;
    part  = found_woken ? woken_part : other_part;
    ret   = !found_woken && other_ret;
  endfunction

  function automatic bit eligible(int i);
    return m_valid[i] && (m_viol[i] || m_fail[i]) && !flushed(id_of(i)) &&
        !(m_last_valid && !precedes(id_of(i), m_last));
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < N; i++) begin
      m_valid[i] = 0;
      m_pending[i] = 0;
      m_viol[i] = 0;
      m_fail[i] = 0;
      m_busy[i] = 0;
      m_squash[i] = 0;
      m_watch[i] = 0;
    end
    m_owed = 0;
    m_head = '0;
    m_order_head = '0;
    m_tail = '0;
    m_count = 0;
    m_ready_count = 0;
    m_active = 0;
    m_last_valid = 0;
    m_held = 0;
    m_ev_order = 0;
    for (int b = 0; b < SLICES; b++) begin
      r_valid[b] = 0;
      p_valid[b] = 0;
      f_valid[b][0] = 0;
      f_valid[b][1] = 0;
    end
  endfunction

  initial begin
    max_busy_o = 0;
    completions_o = 0;
    returns_o = 0;
    violations_o = 0;
    redispatches_o = 0;
    replays_o = 0;
    same_cycle_o = 0;
    exceptions_o = 0;
    flushes_o = 0;
    wraps_o = 0;
    squashes_o = 0;
    squashes_retired_o = 0;
    squash_halted_o = 0;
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
            cycle, probe_line_i, id_of(i), m_squash[i], hold_valid_i, hold_lq_id_i, tso_applies,
            older_open[i], older_open_line[i]);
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
    int taken;
    bit any_viol;
    bit start_held;
    bit start_halted[N];
    bit new_exc[N];
    logic [4:0] new_cause[N];
    bit check_hit[N][2];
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

    // Replay offers: last cycle's pick, while its part still asks for the bank
    for (int b = 0; b < SLICES; b++) begin
      bit v, ret, woken;
      int e, p;
      v = p_valid[b];
      e = p_entry[b];
      p = p_part[b];
      ret = p_ret[b];
      woken = p_woken[b];
      if (v && !(m_valid[e] && !m_halted[e])) v = 0;
      if (v && !ret && !(m_state[e][p] == S_READY && bank_of(
              part_va(e, p), Cfg.banks
          ) == SLICE_W'(b)))
        v = 0;
      if (v && ret && !(m_split[e] && !m_ret_sent[e] && m_state[e][0] == S_DONE &&
                        m_state[e][1] == S_DONE && bank_of(m_addr[e], Cfg.banks) == SLICE_W'(b)))
        v = 0;

      // An offer of a load that this cycle's flush removes may stand or be withdrawn
      if (v && flushed(id_of(e)) && !replay_valid_i[b]) v = 0;
      offer_valid[b] = v;
      offer_entry[b] = e;
      offer_part[b]  = p;
      offer_ret[b]   = ret;
      if (replay_valid_i[b] !== v) begin
        int i;
        i = int'(replay_uop_i[b].lq_id[LQ_IDX_W-1:0]);
        fail($sformatf(
             "bank %0d replay valid %0b, expected %0b (entry %0d, offered entry %0d %s part %0d, model states %s %s split %0b halted %0b return sent %0b)",
             b,
             replay_valid_i[b],
             v,
             e,
             i,
             replay_uop_i[b].kind.name(),
             replay_uop_i[b].part,
             m_state[i][0].name(),
             m_state[i][1].name(),
             m_split[i],
             m_halted[i],
             m_ret_sent[i]
             ));
      end
      if (v) begin
        csl_uop_t u;
        u = replay_uop_i[b];
        if (replay_wake_i[b] !== woken) fail($sformatf("bank %0d replay wake", b));
        if (u.kind !== (ret ? UOP_RETURN : UOP_LOAD)) fail($sformatf("bank %0d replay kind", b));
        if (u.lq_id !== id_of(e))
          fail($sformatf("bank %0d replay lq id %h, expected %h", b, u.lq_id, id_of(e)));
        if (u.size !== m_size[e] || u.is_unsigned !== m_uns[e]) fail("replay size or sign");
        if (u.sq_id !== m_sq[e] || u.skip_stb1 !== m_skip[e]) fail("replay boundary or skip");
        if (u.split !== m_split[e] || u.part !== 1'(p)) fail("replay split or part");
        if (!ret) begin
          if (u.va !== part_va(e, p))
            fail($sformatf("replay va %h, expected %h", u.va, part_va(e, p)));
          if (u.mask !== (m_split[e] ? part_mask(e, p) : part_mask(e, 0))) fail("replay mask");
        end else if (u.data !== assembled(e)) begin
          fail($sformatf("return data %h, expected %h", u.data, assembled(e)));
        end
      end
    end

    // Pick for the next cycle from the state at the start of this one
    for (int b = 0; b < SLICES; b++) begin
      bit granted;
      granted = offer_valid[b] && replay_ready_i[b];
      expected_offer(b, granted, offer_entry[b], offer_part[b], offer_ret[b], p_valid[b],
                     p_entry[b], p_part[b], p_ret[b], p_woken[b]);
    end

    // Check results of cycle 6, and the loads they complete at once
    for (int i = 0; i < N; i++) begin
      check_hit[i][0] = 0;
      check_hit[i][1] = 0;
      fast_due[i] = 0;
    end
    for (int b = 0; b < SLICES; b++) begin
      int i, p;
      if (!f_valid[b][1]) continue;
      if (!check_rsp_valid_i[b] || check_rsp_i[b].lq_id !== f_id[b][1])
        fail($sformatf("bank %0d check result missing for lq id %h", b, f_id[b][1]));
      i = int'(f_id[b][1][LQ_IDX_W-1:0]);
      p = f_part[b][1];
      if (!(m_valid[i] && m_wrap[i] == f_id[b][1][LQ_ID_W-1] && !m_halted[i] &&
            m_state[i][p] == S_CHECK && !flushed(
              f_id[b][1]
          )))
        continue;
      check_hit[i][p]  = 1;
      check_bank[i][p] = b;
      if (check_rsp_i[b].pass && !m_split[i]) fast_due[i] = 1;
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
        if (flushed(id_of(i_hit))) fail("completion of a flushed entry");
        if (complete_i[k].exception !== m_exc[i_hit])
          fail($sformatf("completion exception of entry %0d", i_hit));
        if (m_exc[i_hit]) exceptions_o++;
        if (m_exc[i_hit] && (complete_i[k].cause !== m_cause[i_hit] || complete_i[k].tval !== m_addr[i_hit]))
          fail($sformatf(
               "completion cause %0d tval %h, expected %0d %h",
               complete_i[k].cause,
               complete_i[k].tval,
               m_cause[i_hit],
               m_addr[i_hit]
               ));
        if (!m_exc[i_hit] && !fast_due[i_hit] &&
            !(m_state[i_hit][0] == S_DONE && m_state[i_hit][1] == S_DONE))
          fail("completion before the check");
        if (fast_due[i_hit] && complete_i[k].exception !== 1'b0)
          fail("completion from the check with an exception");
        clear_pending[i_hit] = 1;
        completions_o++;
      end
    end
    for (int i = 0; i < N; i++) begin
      if (fast_due[i] && !clear_pending[i])
        fail($sformatf("entry %0d passed its check but did not complete in cycle 6", i));
    end

    // Redispatch port and events. A request for a load that this cycle's flush
    // removes may be withdrawn in this cycle already.
    if (redispatch_valid_i !== m_held &&
        !(m_held && !redispatch_valid_i && flushed(m_held_payload.lq_id)))
      fail($sformatf("redispatch valid %0b, expected %0b", redispatch_valid_i, m_held));
    if (redispatch_valid_i && redispatch_i !== m_held_payload)
      fail($sformatf("redispatch payload %h, expected %h", redispatch_i, m_held_payload));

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
    start_held = m_held;
    for (int i = 0; i < N; i++) begin
      start_halted[i] = m_halted[i];
      new_exc[i] = 0;
      new_cause[i] = '0;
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
                  if (!new_exc[i]) new_cause[i] = CauseLoadAccess;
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
                if (!new_exc[i])
                  new_cause[i] = walk_done_access_i ? CauseLoadAccess : CauseLoadPage;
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
              cycle, b, r_e3[b].uop.kind.name(), r_e3[b].uop.lq_id, r_e3[b].uop.sq_id,
              r_e3[b].uop.part, r_e3[b].tlb.hit, r_e3[b].tlb.fault, r_e3[b].hit,
              r_e3[b].tlb.pa[PA_W-1:LINE_OFFSET_W]);
        if (check_rsp_valid_i[b])
          $display("lq ref: cycle %0d bank %0d check lq %h pass %0b wait %0b", cycle, b,
                   check_rsp_i[b].lq_id, check_rsp_i[b].pass, check_rsp_i[b].wait_store);
        if (replay_valid_i[b] && replay_ready_i[b])
          $display("lq ref: cycle %0d bank %0d replay granted lq %h part %0d", cycle, b,
                   replay_uop_i[b].lq_id, replay_uop_i[b].part);
      end
      if (redispatch_valid_i)
        $display("lq ref: cycle %0d redispatch lq %h ready %0b", cycle, redispatch_i.lq_id,
                 redispatch_ready_i);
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
        if (!new_exc[i]) new_cause[i] = e.tlb.fault ? e.tlb.cause : CauseLoadPage;
        new_exc[i] = 1;
        m_fault[i][p] = 1;
      end else if (!e.tlb.hit) begin
        if (!walk_woken) begin
          next = S_WALK;
          m_tag[i][p] = int'(e.tlb.walk_id);
        end else if (walk_fault || walk_access) begin
          if (!new_exc[i]) new_cause[i] = walk_access ? CauseLoadAccess : CauseLoadPage;
          new_exc[i] = 1;
          m_fault[i][p] = 1;
        end else begin
          next = S_READY;
        end
      end else if (!e.hit) begin
        next = S_READY;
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
        end
      end
    end

    // First fault completes the load
    for (int i = 0; i < N; i++) begin
      if (new_exc[i] && !start_halted[i]) begin
        m_exc[i] = 1;
        m_cause[i] = new_cause[i];
        m_halted[i] = 1;
        begin
          if (m_completed[i]) fail($sformatf("entry %0d completes twice", i));
          m_pending[i] = 1;
        end
      end
      if (squash_now[i] && m_valid[i]) m_viol[i] = 1;
    end

    // Redispatch register, which sees this cycle's squashes and failed checks
    taken = -1;
    begin
      bit dropped;
      dropped = m_held && flushed(m_held_payload.lq_id);
      if (m_owed && flushed(m_owed_id)) m_owed = 0;
      if (m_held && redispatch_ready_i) begin
        if (!dropped) begin
          for (int i = 0; i < N; i++) begin
            if (!precedes(id_of(i), m_held_payload.lq_id)) m_watch[i] = 0;
          end
          if (!m_owed || precedes(m_held_payload.lq_id, m_owed_id)) m_owed_id = m_held_payload.lq_id;
          m_owed = 1;
        end
        m_held = 0;
        redispatches_o++;
      end else if (dropped) begin
        m_held = 0;
      end
      if (!start_held || redispatch_ready_i || dropped) begin
        int pick;
        pick = -1;
        for (int k = 0; k < m_count && pick < 0; k++) begin
          int i;
          i = int'(add_id(m_head, k) & lq_id_t'(LQ_IDX_W'('1)));
          if (eligible(i)) pick = i;
        end
        if (pick >= 0) begin
          m_held = 1;
          m_held_payload.rob_id = m_rob[pick];
          m_held_payload.lq_id = id_of(pick);
          m_held_payload.sq_id = m_sq[pick];
          m_held_payload.skip_stb1 = m_fail[pick];
          m_viol[pick] = 0;
          m_fail[pick] = 0;
          taken = pick;
          m_last_valid = 1;
          m_last = id_of(pick);
        end else if (m_last_valid && flushed(m_last)) begin
          m_last_valid = 0;
        end
      end else if (m_last_valid && flushed(m_last)) begin
        m_last_valid = 0;
      end
    end

    // Store ordering causes count from the next cycle, except at the entry taken now
    for (int i = 0; i < N; i++) begin
      if (new_viol[i] && m_valid[i] && i != taken) m_viol[i] = 1;
    end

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
          m_halted[i] = 0;
          m_viol[i] = 0;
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
      f_id[b][1] = f_id[b][0];
      f_part[b][1] = f_part[b][0];
      f_valid[b][0] = next_follow[b] && !flushed(r_e3[b].uop.lq_id);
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
  endtask

endmodule
