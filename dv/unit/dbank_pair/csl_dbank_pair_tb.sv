// Bank pair unit testbench

module csl_dbank_pair_tb;
  import csl_pkg::*;
  import csl_dbank_ref_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgB;
  localparam int unsigned Lower = 2;
  localparam int unsigned Sides = 2;
  localparam int unsigned CreditW = $clog2(Cfg.wb_entries + 1);
  localparam int unsigned Mshrs = 4;
  localparam int unsigned Pages = 6;
  localparam int unsigned LocalPages = 4;
  localparam longint CycleLimit = 200000;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // Ports of each bank, side 0 the lower bank
  logic              [  Sides-1:0] slot_allow;
  logic              [  Sides-1:0] e1_valid;
  csl_uop_t                        e1_uop          [Sides];
  logic              [  Sides-1:0] reroute_valid;
  csl_uop_t                        reroute_uop     [Sides];
  logic              [  Sides-1:0] reroute_pop;
  logic              [  Sides-1:0] lq_replay_valid;
  csl_uop_t                        lq_replay_uop   [Sides];
  logic              [  Sides-1:0] lq_replay_wake;
  logic              [  Sides-1:0] lq_replay_ready;
  logic              [  Sides-1:0] sq_replay_valid;
  csl_uop_t                        sq_replay_uop   [Sides];
  logic              [  Sides-1:0] sq_replay_ready;
  logic              [  Sides-1:0] fill_ready;
  logic              [  Sides-1:0] fill_done;
  logic              [  Sides-1:0] probe_ready;
  logic              [  Sides-1:0] probe_done;
  logic              [  Sides-1:0] wb_ready;
  logic              [CreditW-1:0] wb_credit       [Sides];
  logic              [  Sides-1:0] e2_valid;
  csl_uop_t                        e2_uop          [Sides];
  csl_tlb_rsp_t                    tlb_rsp         [Sides];
  csl_e3_t                         e3              [Sides];
  csl_e4_t                         e4              [Sides];
  logic              [  Sides-1:0] uop_idle;
  logic              [  Sides-1:0] idle;
  csl_pair_t                       pair_event      [Sides];

  // Inputs that csl_lsu gives both banks of a pair
  logic                            fill_valid;
  csl_fill_t                       fill;
  logic                            probe_valid;
  csl_probe_t                      probe;
  logic                            read_sent_valid;
  line_t                           read_sent_line;
  logic              [ALIAS_W-1:0] read_sent_alias;
  logic                            wb_valid;
  csl_store_commit_t               wb_store;
  logic                            flush_valid;
  csl_flush_t                      flush_point;
  logic              [  Sides-1:0] copy_live = '1;

  for (genvar side = 0; side < Sides; side++) begin : g_bank
    csl_dbank #(
        .Cfg (Cfg),
        .Bank(Lower + side)
    ) u_dbank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .slot_allow_o     (slot_allow[side]),
        .e1_valid_i       (e1_valid[side]),
        .e1_uop_i         (e1_uop[side]),
        .reroute_valid_i  (reroute_valid[side]),
        .reroute_uop_i    (reroute_uop[side]),
        .reroute_pop_o    (reroute_pop[side]),
        .lq_replay_valid_i(lq_replay_valid[side]),
        .lq_replay_uop_i  (lq_replay_uop[side]),
        .lq_replay_wake_i (lq_replay_wake[side]),
        .lq_replay_ready_o(lq_replay_ready[side]),
        .sq_replay_valid_i(sq_replay_valid[side]),
        .sq_replay_uop_i  (sq_replay_uop[side]),
        .sq_replay_ready_o(sq_replay_ready[side]),
        .fill_valid_i     (fill_valid),
        .fill_i           (fill),
        .fill_ready_o     (fill_ready[side]),
        .fill_done_o      (fill_done[side]),
        .probe_valid_i    (probe_valid),
        .probe_i          (probe),
        .probe_ready_o    (probe_ready[side]),
        .probe_done_o     (probe_done[side]),
        .read_sent_valid_i(read_sent_valid),
        .read_sent_line_i (read_sent_line),
        .read_sent_alias_i(read_sent_alias),
        .wb_valid_i       (wb_valid),
        .wb_i             (wb_store),
        .wb_ready_o       (wb_ready[side]),
        .wb_credit_o      (wb_credit[side]),
        .e2_valid_o       (e2_valid[side]),
        .e2_uop_o         (e2_uop[side]),
        .tlb_rsp_i        (tlb_rsp[side]),
        .e3_o             (e3[side]),
        .e4_o             (e4[side]),
        .flush_valid_i    (flush_valid),
        .flush_i          (flush_point),
        .stb1_purge_i     (1'b0),
        .copy_live_i      (copy_live[side]),
        .map_request_i    (MAP_FULL),
        .fence_freeze_i   (1'b0),
        .fence_clear_i    (1'b0),
        .uop_idle_o       (uop_idle[side]),
        .idle_o           (idle[side]),
        .pair_active_i    (1'b1),
        .pair_i           (pair_event[side^1]),
        .pair_o           (pair_event[side])
    );
  end

  csl_dbank_ref model;
  int unsigned seed;
  longint cycle;

  // Address map: VA[6] selects pair 1, VA[11:7] the set, VA[13:12] alias the page
  function automatic longint unsigned line_va(int unsigned page, int unsigned alias_bits,
                                              int unsigned index);
    return ((64'h40 + 64'(page)) << 14) | (64'(alias_bits) << 12) | (64'(index) << 7) |
        (64'(Lower / 2) << 6);
  endfunction

  function automatic longint unsigned translate(longint unsigned va);
    longint unsigned page;
    page = (va >> 14) - 64'h40;
    return ((64'h2000 + page) << 12) | (va & 64'hFFF);
  endfunction

  // Only VA[12] selects an alias set in variant B
  function automatic int unsigned alias_of_va(longint unsigned va);
    return int'((va >> 12) & 1);
  endfunction

  function automatic logic [SET_W-1:0] line_set(longint unsigned line, int unsigned alias_bits);
    return SET_W'(((alias_bits & 1) << 5) | ((line >> 1) & 'h1F));
  endfunction

  function automatic longint unsigned copy_key(longint unsigned line, int unsigned alias_bits);
    return (line << 1) | 64'(alias_bits & 1);
  endfunction

  function automatic int unsigned random_index();
    int unsigned pick;
    pick = $urandom_range(2);
    return (pick == 2) ? 5 : pick;
  endfunction

  function automatic int unsigned random_alias();
    return ($urandom_range(99) < 80) ? 0 : $urandom_range(3);
  endfunction

  // Identifiers
  lq_id_t next_lq;
  sq_id_t next_sq;

  function automatic int side_of_lq(lq_id_t id);
    return int'(id[0]);
  endfunction

  function automatic csl_uop_t make_load(longint unsigned va, mem_size_e size, logic is_unsigned);
    csl_uop_t uop;
    int unsigned bytes;
    uop = '0;
    bytes = 1 << int'(size);
    uop.kind = UOP_LOAD;
    uop.size = size;
    uop.is_unsigned = is_unsigned;
    uop.va = va;
    uop.mask = GRANULE_BYTES'(((1 << bytes) - 1) << (va & 7));
    uop.lq_id = next_lq;
    uop.sq_id = next_sq;
    next_lq = lq_inc(next_lq, Cfg.lq_entries);
    return uop;
  endfunction

  function automatic longint unsigned store_granule();
    return line_va($urandom_range(3), 0, $urandom_range(1)) | (64'($urandom_range(1)) << 3);
  endfunction

  function automatic csl_uop_t random_load();
    mem_size_e size;
    int unsigned bytes;
    longint unsigned va;
    size  = mem_size_e'($urandom_range(3));
    bytes = 1 << int'(size);
    if ($urandom_range(99) < 30) begin
      va = store_granule() | 64'($urandom_range(8 - bytes));
    end else begin
      va = line_va($urandom_range(Pages - 1), random_alias(), random_index()) |
          (64'($urandom_range(7)) << 3) | 64'($urandom_range(8 - bytes));
    end
    return make_load(va, size, 1'($urandom_range(1)));
  endfunction

  function automatic csl_uop_t make_store(longint unsigned va, logic [7:0] mask, logic nfs);
    csl_uop_t uop;
    uop = '0;
    uop.kind = UOP_STORE;
    uop.size = SIZE_D;
    uop.va = va;
    uop.mask = mask;
    uop.nfs = nfs;
    uop.data = {$urandom(), $urandom()};
    uop.lq_id = next_lq;
    uop.sq_id = next_sq;
    next_sq = sq_inc(next_sq, Cfg.stb2_entries);
    return uop;
  endfunction

  function automatic logic [7:0] random_mask();
    return ($urandom_range(2) == 0) ? 8'hFF : 8'($urandom_range(1, 255));
  endfunction

  // Source queues of each bank, and the µops issued on both ports of the pair
  csl_uop_t issue_q[Sides][$];
  csl_uop_t reroute_q[Sides][$];
  csl_uop_t lq_q[Sides][$];
  bit lq_wake_q[Sides][$];
  csl_uop_t sq_q[Sides][$];
  csl_uop_t twin_q[$];
  bit [Sides-1:0] allow_last;
  bit hold_sources;
  bit issue_stream[Sides];
  bit twin_now;
  bit flush_now;
  csl_flush_t flush_cur;
  bit hold_commits;
  bit trace;

  typedef struct {
    csl_uop_t uop;
    longint   due;
  } parked_t;
  parked_t parked[$];

  // Expected pipeline of each bank
  typedef struct {
    bit                         valid;
    bit                         twin;
    csl_uop_t                   uop;
    longint                     e2_cycle;
    bit                         tlb_ok;
    longint unsigned            pa;
    bit                         hit;
    logic [GRANULE_BYTES-1:0]   stb1;
    sq_id_t [GRANULE_BYTES-1:0] stb1_sq;
  } stage_t;
  stage_t st_e2[Sides], st_e3[Sides], st_e4[Sides];
  csl_tlb_rsp_t tlb_next[Sides];
  bit tlb_next_ok[Sides];
  bit tlb_inject;

  // Results of tracked loads
  typedef struct {
    bit                       done;
    bit                       seen[Sides];
    bit                       first_hit[Sides];
    logic [GRANULE_BYTES-1:0] first_stb1[Sides];
    logic [XLEN-1:0]          data;
    longint                   data_cycle;
  } result_t;
  result_t results[int];

  // Executed stores by SQ id, for the bytes STB1 supplies
  typedef struct {
    longint                        left_at;
    longint unsigned               pa;
    logic [GRANULE_BYTES-1:0]      mask;
    logic [GRANULE_BYTES-1:0][7:0] data;
  } store_record_t;
  store_record_t stores[int];
  typedef struct {
    csl_store_commit_t store;
    longint            due;
  } pending_t;
  pending_t commit_q[$];
  csl_store_commit_t wb_q[$];
  bit wb_next_have;
  csl_store_commit_t wb_next;

  // MSHRs and the L2
  typedef enum int {
    M_FREE,
    M_PROBE,
    M_SEND,
    M_SENT,
    M_FILL,
    M_PRESENT,
    M_HANDED
  } mshr_state_e;
  typedef struct {
    mshr_state_e state;
    longint unsigned line;
    int unsigned alias_bits;
    longint due;
    bit error;
    logic [LINE_BYTES-1:0][7:0] data;
  } mshr_t;
  mshr_t mshr[Mshrs];
  typedef struct {
    int m;
    csl_uop_t uop;
  } waiter_t;
  waiter_t waiters[$];
  int fill_order[$];
  int handed[$];
  int unsigned fill_delay_max;
  int unsigned l2_alias[longint unsigned];
  bit remote_pending[longint unsigned];

  // Probes: kind 0 plain, 1 for an MSHR, 2 remote write
  typedef struct {
    int kind;
    int m;
    longint unsigned line;
    int unsigned alias_bits;
    longint slot;
  } probe_t;
  probe_t probe_q[$];
  probe_t probe_flight[$];
  int probes_done;
  int probe_latency;

  // Cycles in which each copy was last installed and last invalidated
  longint installed_at[longint unsigned];
  longint removed_at[longint unsigned];

  // Slot history of the last two cycles, for the fill rule
  bit [1:0] slot_used_hist[Sides];

  // Counts
  int unsigned count_twin_loads, count_twin_hits, count_twin_misses, count_twin_stores;
  int unsigned count_hits, count_misses, count_fills, count_fill_errors, count_probes, count_wb;
  int unsigned count_stb1_bytes, count_resets, count_first_cycle;
  int unsigned count_fill_partner_busy, count_probe_partner_busy, count_flushes;
  int unsigned random_cycles;

  function automatic int find_mshr(longint unsigned line);
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state != M_FREE && mshr[m].line == line) return m;
    end
    return -1;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_FREE) return m;
    end
    return -1;
  endfunction

  function automatic bit killed(csl_uop_t uop);
    if (!flush_now) return 1'b0;
    if (uop.kind == UOP_STORE) return !sq_older(uop.sq_id, flush_cur.sq_id);
    return !lq_older(uop.lq_id, flush_cur.lq_id);
  endfunction

  // Open a miss, probing the old alias first as the L2 does
  function automatic void open_mshr(int m, longint unsigned line, int unsigned alias_bits);
    mshr[m].line = line;
    mshr[m].alias_bits = alias_bits & 1;
    mshr[m].error = tlb_inject && $urandom_range(99) < 3;
    mshr[m].due = cycle + longint'($urandom_range(1, 4));
    if (l2_alias.exists(line) && l2_alias[line] != (alias_bits & 1)) begin
      probe_q.push_back('{kind: 1, m: m, line: line, alias_bits: l2_alias[line], slot: 0});
      l2_alias.delete(line);
      mshr[m].state = M_PROBE;
    end else begin
      mshr[m].state = M_SEND;
    end
  endfunction

  function automatic void remote_write(longint unsigned line);
    remote_pending[line] = 1'b1;
    probe_q.push_back('{kind: 2, m: -1, line: line,
                      alias_bits: l2_alias.exists(line) ? l2_alias[line] : 0, slot: 0});
    l2_alias.delete(line);
  endfunction

  function automatic csl_store_commit_t store_at(longint unsigned va, logic [7:0] mask,
                                                 logic [63:0] data, sq_id_t sq_id);
    csl_store_commit_t store;
    store = '0;
    store.sq_id = sq_id;
    store.pa = PA_W'(translate(va));
    store.alias_bits = ALIAS_W'(alias_of_va(va));
    store.mask = mask;
    store.data = data;
    return store;
  endfunction

  // A committed store that no bank executed carries an SQ id already gone from STB1
  function automatic csl_store_commit_t random_store();
    longint unsigned va;
    va = line_va($urandom_range(LocalPages - 1), random_alias(), random_index()) |
        (64'($urandom_range(7)) << 3);
    return store_at(
        va, 8'($urandom_range(1, 255)), {$urandom(), $urandom()}, sq_id_t'(next_sq - 8'd120)
    );
  endfunction

  // A hit on a copy needs an install after its last invalidation
  function automatic bit may_hit(longint unsigned key, longint e2_cycle);
    if (!installed_at.exists(key) || installed_at[key] > e2_cycle + 1) return 1'b0;
    if (removed_at.exists(
            key
        ) && removed_at[key] >= installed_at[key] && removed_at[key] < e2_cycle)
      return 1'b0;
    return 1'b1;
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    int m_sent;
    e1_valid = '0;
    reroute_valid = '0;
    lq_replay_valid = '0;
    lq_replay_wake = '0;
    sq_replay_valid = '0;
    for (int s = 0; s < Sides; s++) begin
      e1_uop[s] = '0;
      reroute_uop[s] = '0;
      lq_replay_uop[s] = '0;
      sq_replay_uop[s] = '0;
      tlb_rsp[s] = tlb_next[s];
    end
    fill_valid = 1'b0;
    fill = '0;
    probe_valid = 1'b0;
    probe = '0;
    read_sent_valid = 1'b0;
    read_sent_line = '0;
    read_sent_alias = '0;
    wb_valid = 1'b0;
    wb_store = '0;
    flush_valid = 1'b0;
    flush_point = '0;
    twin_now = 1'b0;
    if (!rst_ni) return;
    flush_valid = flush_now;
    flush_point = flush_cur;

    // Issue on both ports of the pair
    if (!hold_sources && twin_q.size() > 0 && allow_last == '1 && $urandom_range(3) != 0) begin
      e1_valid  = '1;
      e1_uop[0] = twin_q[0];
      e1_uop[1] = twin_q[0];
      if (twin_q[0].kind == UOP_STORE) e1_uop[1].pair_copy = 1'b1;
      twin_now = 1'b1;
    end

    // Slot sources of each bank
    for (int s = 0; s < Sides; s++) begin
      if (hold_sources) continue;
      if (!twin_now && allow_last[s] && issue_q[s].size() > 0 && (issue_stream[s] || $urandom_range(
              3
          ) != 0)) begin
        e1_valid[s] = 1'b1;
        e1_uop[s]   = issue_q[s][0];
      end
      if (reroute_q[s].size() > 0) begin
        reroute_valid[s] = 1'b1;
        reroute_uop[s]   = reroute_q[s][0];
      end
      if (lq_q[s].size() > 0) begin
        lq_replay_valid[s] = 1'b1;
        lq_replay_uop[s]   = lq_q[s][0];
        lq_replay_wake[s]  = lq_wake_q[s][0];
      end
      if (sq_q[s].size() > 0) begin
        sq_replay_valid[s] = 1'b1;
        sq_replay_uop[s]   = sq_q[s][0];
      end
    end

    // READ sent, one a cycle
    m_sent = -1;
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_SEND && mshr[m].due <= cycle && m_sent < 0 && !hold_sources) begin
        m_sent = m;
        mshr[m].state = M_SENT;
        read_sent_valid = 1'b1;
        read_sent_line = line_t'(mshr[m].line);
        read_sent_alias = ALIAS_W'(mshr[m].alias_bits);
      end
    end

    // Fill and probe, offered to both banks
    if (fill_order.size() > 0 && !hold_sources) begin
      int m;
      m = fill_order[0];
      fill_valid = 1'b1;
      fill.mshr_id = mshr_id_t'(m);
      fill.line = line_t'(mshr[m].line);
      fill.set = line_set(mshr[m].line, mshr[m].alias_bits);
      fill.data = mshr[m].data;
      fill.error = mshr[m].error;
    end
    if (probe_q.size() > 0 && !hold_sources) begin
      probe_valid = 1'b1;
      probe.line = line_t'(probe_q[0].line);
      probe.alias_bits = ALIAS_W'(probe_q[0].alias_bits);
    end

    // Committed store, sent against the credit of the previous cycle
    if (wb_next_have) begin
      wb_valid = 1'b1;
      wb_store = wb_next;
    end
  endtask

  // Check the bytes of a load that hit
  task automatic check_load(int s, stage_t st);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (!st.uop.mask[b]) continue;
      if (st.stb1[b]) begin
        int key;
        key = int'(st.stb1_sq[b]);
        if (!stores.exists(
                key
            ) || stores[key].left_at < st.e2_cycle || !stores[key].mask[b] ||
                (stores[key].pa >> 3) != (st.pa >> 3) || e4[s].raw[b] !== stores[key].data[b]) begin
          $fatal(1, "cycle %0d: bank %0d load lq %0d byte %0d read %h from STB1 sq %0d", cycle,
                 Lower + s, st.uop.lq_id, b, e4[s].raw[b], key);
        end
        count_stb1_bytes++;
      end else begin
        longint unsigned pa;
        pa = (st.pa & ~64'h7) + 64'(b);
        if (!model.load_byte_ok(pa, e4[s].raw[b], st.e2_cycle)) begin
          $fatal(1, "cycle %0d: bank %0d load lq %0d va %h byte %0d read %h, model %h or %h",
                 cycle, Lower + s, st.uop.lq_id, st.uop.va, b, e4[s].raw[b], model.value_at(
                 pa, st.e2_cycle - 1), model.value_at(pa, st.e2_cycle));
        end
      end
    end
    if (e4[s].data !== csl_dbank_ref::load_value(
            e4[s].raw, st.uop.size, st.uop.is_unsigned, int'(st.uop.va[2:0])
        )) begin
      $fatal(1, "cycle %0d: bank %0d load lq %0d data %h not aligned from raw %h", cycle,
             Lower + s, st.uop.lq_id, e4[s].data, e4[s].raw);
    end
  endtask

  function automatic void park(csl_uop_t uop, int unsigned low, int unsigned high);
    parked.push_back('{uop: uop, due: cycle + longint'($urandom_range(low, high))});
  endfunction

  function automatic bit waiting(int m, lq_id_t lq_id);
    foreach (waiters[i]) if (waiters[i].m == m && waiters[i].uop.lq_id == lq_id) return 1'b1;
    return 1'b0;
  endfunction

  // A load in E3: judge its hit and send a miss to the MSHRs
  task automatic load_in_e3(int s);
    longint unsigned line;
    int key;
    key = int'(st_e3[s].uop.lq_id);
    if (results.exists(key) && !results[key].seen[s] && st_e3[s].tlb_ok) begin
      results[key].seen[s] = 1'b1;
      results[key].first_hit[s] = e3[s].hit;
      results[key].first_stb1[s] = e3[s].fwd.stb1;
    end
    st_e3[s].stb1 = e3[s].fwd.stb1 & st_e3[s].uop.mask;
    st_e3[s].stb1_sq = e3[s].fwd.sq_id;
    st_e3[s].hit = e3[s].hit;

    if (trace) begin
      $display("cycle %0d: bank %0d E3 load lq %0d va %h translated %0d hit %0d STB1 %b of %b",
               cycle, Lower + s, st_e3[s].uop.lq_id, st_e3[s].uop.va, st_e3[s].tlb_ok, e3[s].hit,
               e3[s].fwd.stb1, st_e3[s].uop.mask);
    end

    // The partner of a twin load leaves the miss to the lower bank
    if (st_e3[s].twin && s == 1) return;
    if (!st_e3[s].tlb_ok) begin
      if (e3[s].hit) $fatal(1, "cycle %0d: bank %0d hit without a translation", cycle, Lower + s);
      park(st_e3[s].uop, 3, 20);
      return;
    end
    line = st_e3[s].pa >> LINE_OFFSET_W;
    if ((st_e3[s].uop.mask & ~st_e3[s].stb1) == 0) begin
      if (!e3[s].hit) begin
        $fatal(1, "cycle %0d: bank %0d load lq %0d took every byte from STB1 but missed", cycle,
               Lower + s, st_e3[s].uop.lq_id);
      end
      return;
    end
    if (e3[s].hit) begin
      count_hits++;
      if (!may_hit(copy_key(line, alias_of_va(st_e3[s].uop.va)), st_e3[s].e2_cycle)) begin
        $fatal(1, "cycle %0d: bank %0d load lq %0d hit line %h alias %0d, which is not installed",
               cycle, Lower + s, st_e3[s].uop.lq_id, line, alias_of_va(st_e3[s].uop.va));
      end
      return;
    end
    count_misses++;
    begin
      int m;
      m = find_mshr(line);
      if (m >= 0 && mshr[m].state != M_HANDED) begin
        if (!waiting(m, st_e3[s].uop.lq_id)) waiters.push_back('{m: m, uop: st_e3[s].uop});
      end else if (m < 0 && !remote_pending.exists(line) && free_mshr() >= 0) begin
        m = free_mshr();
        open_mshr(m, line, alias_of_va(st_e3[s].uop.va));
        waiters.push_back('{m: m, uop: st_e3[s].uop});
      end else begin
        park(st_e3[s].uop, 4, 30);
      end
    end
  endtask

  // Remove the flushed µops from every source, and uncommitted stores from STB1
  function automatic void apply_flush();
    for (int s = 0; s < Sides; s++) begin
      for (int i = 0; i < issue_q[s].size(); i++)
      if (killed(issue_q[s][i])) begin
        issue_q[s].delete(i);
        i--;
      end
      for (int i = 0; i < reroute_q[s].size(); i++)
      if (killed(reroute_q[s][i])) begin
        reroute_q[s].delete(i);
        i--;
      end
      for (int i = 0; i < sq_q[s].size(); i++)
      if (killed(sq_q[s][i])) begin
        sq_q[s].delete(i);
        i--;
      end
      for (int i = 0; i < lq_q[s].size(); i++) begin
        if (killed(lq_q[s][i])) begin
          lq_q[s].delete(i);
          lq_wake_q[s].delete(i);
          i--;
        end
      end
    end
    for (int i = 0; i < twin_q.size(); i++)
    if (killed(twin_q[i])) begin
      twin_q.delete(i);
      i--;
    end
    for (int i = 0; i < parked.size(); i++)
    if (killed(parked[i].uop)) begin
      parked.delete(i);
      i--;
    end
    for (int i = 0; i < waiters.size(); i++)
    if (killed(waiters[i].uop)) begin
      waiters.delete(i);
      i--;
    end
    for (int i = 0; i < commit_q.size(); i++) begin
      if (!sq_older(commit_q[i].store.sq_id, flush_cur.sq_id)) begin
        stores[int'(commit_q[i].store.sq_id)].left_at = cycle;
        commit_q.delete(i);
        i--;
      end
    end
    next_lq   = flush_cur.lq_id;
    next_sq   = flush_cur.sq_id;
    flush_now = 1'b0;
    count_flushes++;
  endfunction

  // Sample outputs, check them and update the model
  task automatic sample ();
    int grants[Sides];
    csl_uop_t granted[Sides];
    bit granted_twin[Sides];
    stage_t next_e2[Sides];

    if (!rst_ni) begin
      for (int s = 0; s < Sides; s++) begin
        if (slot_allow[s] || wb_ready[s] || fill_ready[s] || probe_ready[s] ||
            lq_replay_ready[s] || sq_replay_ready[s] || reroute_pop[s] || e3[s].valid ||
            e4[s].valid || e2_valid[s] || fill_done[s] || probe_done[s]) begin
          $fatal(1, "cycle %0d: bank %0d output active in reset", cycle, Lower + s);
        end
      end
      allow_last = '0;
      slot_used_hist[0] = '0;
      slot_used_hist[1] = '0;
      return;
    end

    // Fills and probes take the same slot in both banks
    if (fill_ready[0] !== fill_ready[1]) begin
      $fatal(1, "cycle %0d: fill ready %b in the two banks of the pair", cycle, fill_ready);
    end
    if (probe_ready[0] !== probe_ready[1]) begin
      $fatal(1, "cycle %0d: probe ready %b in the two banks of the pair", cycle, probe_ready);
    end
    if (fill_ready[0] && !fill_valid) $fatal(1, "cycle %0d: fill ready without a fill", cycle);
    if (probe_ready[0] && !probe_valid) $fatal(1, "cycle %0d: probe ready without a probe", cycle);

    // Committed stores are taken by both write buffers
    if (wb_valid && wb_ready !== '1) begin
      $fatal(1, "cycle %0d: write buffers ready %b for a store sent against their credit", cycle,
             wb_ready);
    end

    // Pipeline stages against the expectation
    for (int s = 0; s < Sides; s++) begin
      if (st_e2[s].valid) begin
        if (!e2_valid[s] || e2_uop[s] !== st_e2[s].uop) begin
          $fatal(1, "cycle %0d: bank %0d E2 missing lq %0d sq %0d", cycle, Lower + s,
                 st_e2[s].uop.lq_id, st_e2[s].uop.sq_id);
        end
      end else if (e2_valid[s]) begin
        $fatal(1, "cycle %0d: bank %0d unexpected E2 µop", cycle, Lower + s);
      end
      if (e3[s].valid !== st_e3[s].valid || (st_e3[s].valid && e3[s].uop !== st_e3[s].uop)) begin
        $fatal(1, "cycle %0d: bank %0d E3 valid %0d expected %0d", cycle, Lower + s, e3[s].valid,
               st_e3[s].valid);
      end
      if (e4[s].valid !== st_e4[s].valid || (st_e4[s].valid && e4[s].uop !== st_e4[s].uop)) begin
        $fatal(1, "cycle %0d: bank %0d E4 valid %0d expected %0d", cycle, Lower + s, e4[s].valid,
               st_e4[s].valid);
      end
    end

    // Loads in E3, and twin loads against each other
    for (int s = 0; s < Sides; s++) begin
      if (st_e3[s].valid && st_e3[s].uop.kind == UOP_LOAD) load_in_e3(s);
      if (st_e3[s].valid && st_e3[s].uop.kind == UOP_STORE && (s == 0 || !st_e3[s].twin) &&
          !st_e3[s].uop.nfs) begin
        int key;
        key = int'(st_e3[s].uop.sq_id);
        stores[key] = '{
            left_at: Never,
            pa: st_e3[s].pa,
            mask: st_e3[s].uop.mask,
            data: st_e3[s].uop.data
        };
        commit_q.push_back('{
                           store:
                           store_at
                           (
                               st_e3[s].uop.va,
                               st_e3[s].uop.mask,
                               st_e3[s].uop.data,
                               st_e3[s].uop.sq_id
                           ),
                           due: cycle + longint'($urandom_range(2, 40))});
      end
    end
    for (int s = 0; s < Sides; s++) begin
      if (trace && st_e3[s].valid && st_e3[s].uop.kind == UOP_STORE) begin
        $display("cycle %0d: bank %0d E3 store sq %0d va %h pair_copy %0d", cycle, Lower + s,
                 st_e3[s].uop.sq_id, st_e3[s].uop.va, st_e3[s].uop.pair_copy);
      end
    end
    if (st_e3[0].twin && st_e3[1].twin && st_e3[0].uop.kind == UOP_LOAD) begin
      count_twin_loads++;
      if (e3[0].hit !== e3[1].hit || (e3[0].hit && e3[0].way !== e3[1].way) ||
          st_e3[0].stb1 !== st_e3[1].stb1) begin
        $fatal(1, "cycle %0d: twin load lq %0d hit %b way %0d/%0d STB1 %b/%b in the two banks",
               cycle, st_e3[0].uop.lq_id, {e3[1].hit, e3[0].hit}, e3[0].way, e3[1].way,
               st_e3[0].stb1, st_e3[1].stb1);
      end
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (st_e3[0].stb1[b] && e3[0].fwd.sq_id[b] !== e3[1].fwd.sq_id[b]) begin
          $fatal(1, "cycle %0d: twin load lq %0d byte %0d from sq %0d and %0d", cycle,
                 st_e3[0].uop.lq_id, b, e3[0].fwd.sq_id[b], e3[1].fwd.sq_id[b]);
        end
      end
      if (e3[0].hit) count_twin_hits++;
      else count_twin_misses++;
    end

    // Loads in E4
    for (int s = 0; s < Sides; s++) begin
      if (st_e4[s].valid && st_e4[s].uop.kind == UOP_LOAD && st_e4[s].tlb_ok && st_e4[s].hit) begin
        int key;
        check_load(s, st_e4[s]);
        key = int'(st_e4[s].uop.lq_id);
        if (results.exists(key) && !results[key].done) begin
          results[key].done = 1'b1;
          results[key].data = e4[s].data;
          results[key].data_cycle = cycle;
        end
      end
    end
    if (st_e4[0].twin && st_e4[1].twin && st_e4[0].uop.kind == UOP_LOAD && st_e4[0].hit) begin
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (st_e4[0].uop.mask[b] && e4[0].raw[b] !== e4[1].raw[b]) begin
          $fatal(1, "cycle %0d: twin load lq %0d va %h byte %0d read %h and %h in the two banks",
                 cycle, st_e4[0].uop.lq_id, st_e4[0].uop.va, b, e4[0].raw[b], e4[1].raw[b]);
        end
      end
    end

    // Grants of this cycle
    for (int s = 0; s < Sides; s++) begin
      grants[s] = 0;
      granted[s] = '0;
      granted_twin[s] = 1'b0;
      if (e1_valid[s]) begin
        grants[s]++;
        if (twin_now) begin
          granted[s] = e1_uop[s];
          granted_twin[s] = 1'b1;
        end else begin
          granted[s] = issue_q[s].pop_front();
        end
      end
      if (reroute_pop[s]) begin
        if (!reroute_valid[s])
          $fatal(1, "cycle %0d: bank %0d reroute popped while empty", cycle, Lower + s);
        grants[s]++;
        granted[s] = reroute_q[s].pop_front();
      end
      if (lq_replay_ready[s]) begin
        if (!lq_replay_valid[s])
          $fatal(1, "cycle %0d: bank %0d LQ replay ready while idle", cycle, Lower + s);
        grants[s]++;
        granted[s] = lq_q[s].pop_front();
        void'(lq_wake_q[s].pop_front());
      end
      if (sq_replay_ready[s]) begin
        if (!sq_replay_valid[s])
          $fatal(1, "cycle %0d: bank %0d STB2 replay ready while idle", cycle, Lower + s);
        grants[s]++;
        granted[s] = sq_q[s].pop_front();
      end
      if (grants[s] > 1)
        $fatal(1, "cycle %0d: bank %0d granted %0d µops in one slot", cycle, Lower + s, grants[s]);
    end
    if (twin_now) begin
      void'(twin_q.pop_front());
      if (granted[0].kind == UOP_STORE) count_twin_stores++;
    end

    // A probe slot is shared by both banks, and the two slots before a fill ready are its own
    if (probe_ready[0] && (grants[0] != 0 || grants[1] != 0)) begin
      $fatal(1, "cycle %0d: a µop shares the slot of a probe (grants %0d %0d)", cycle, grants[0],
             grants[1]);
    end
    if (fill_ready[0] && (slot_used_hist[0] != 0 || slot_used_hist[1] != 0)) begin
      $fatal(1, "cycle %0d: a µop or probe took a slot of the fill (slots %b %b)", cycle,
             slot_used_hist[0], slot_used_hist[1]);
    end
    for (int s = 0; s < Sides; s++) begin
      slot_used_hist[s] = {slot_used_hist[s][0], grants[s] != 0 || probe_ready[0]};
    end

    // Count fills and probes offered while only one bank gave its slot to a µop
    if ((grants[0] != 0) != (grants[1] != 0)) begin
      if (fill_valid && !fill_ready[0]) count_fill_partner_busy++;
      if (probe_valid && !probe_ready[0]) count_probe_partner_busy++;
    end

    // Fill handshake and completion, seen at the lower bank
    if (fill_ready[0]) begin
      int m;
      m = fill_order.pop_front();
      mshr[m].state = M_HANDED;
      handed.push_back(m);
      if (mshr[m].error) begin
        count_fill_errors++;
      end else begin
        l2_alias[mshr[m].line] = mshr[m].alias_bits;
        installed_at[copy_key(mshr[m].line, mshr[m].alias_bits)] = cycle;
      end
      count_fills++;
    end
    if (fill_done[0]) begin
      int m, place;
      if (handed.size() == 0) $fatal(1, "cycle %0d: fill done without a fill", cycle);
      m = handed.pop_front();

      // Offer the woken loads ahead of other replays, to the bank of their LQ index
      for (int w = 0; w < waiters.size(); w++) begin
        if (waiters[w].m == m) begin
          int s;
          s = side_of_lq(waiters[w].uop.lq_id);
          if (mshr[m].error && results.exists(int'(waiters[w].uop.lq_id))) begin
            park(waiters[w].uop, 2, 6);
          end else if (!mshr[m].error) begin
            place = 0;
            while (place < lq_wake_q[s].size() && lq_wake_q[s][place]) place++;
            lq_q[s].insert(place, waiters[w].uop);
            lq_wake_q[s].insert(place, 1'b1);
          end
          waiters.delete(w);
          w--;
        end
      end
      mshr[m].state = M_FREE;
    end

    // Probe handshake, and its acknowledgement in order at a fixed distance
    if (probe_ready[0]) begin
      probe_t taken;
      taken = probe_q.pop_front();
      taken.slot = cycle;
      removed_at[copy_key(taken.line, taken.alias_bits)] = cycle;
      probe_flight.push_back(taken);
    end
    if (probe_done[0]) begin
      probe_t done;
      if (probe_flight.size() == 0) $fatal(1, "cycle %0d: probe done without a probe", cycle);
      done = probe_flight.pop_front();
      if (probe_latency < 0) probe_latency = int'(cycle - done.slot);
      if (cycle - done.slot != longint'(probe_latency)) begin
        $fatal(1, "cycle %0d: probe of line %h done %0d cycles after its slot, the first after %0d",
               cycle, done.line, cycle - done.slot, probe_latency);
      end
      count_probes++;
      probes_done++;
      if (done.kind == 1) begin
        mshr[done.m].state = M_SEND;
      end else if (done.kind == 2) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if ($urandom_range(3) == 0) begin
            model.write((done.line << LINE_OFFSET_W) + 64'(b), 8'($urandom()), cycle);
          end
        end
        remote_pending.delete(done.line);
      end
    end

    // READ sent: the L2 returns the line as it is now
    if (read_sent_valid) begin
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr[m].state == M_SENT && line_t'(mshr[m].line) == read_sent_line) begin
          mshr[m].data  = model.line_now(mshr[m].line);
          mshr[m].state = M_FILL;
          mshr[m].due   = cycle + longint'($urandom_range(2, fill_delay_max));
        end
      end
    end

    // Committed store taken: memory changes and the store leaves STB1
    if (wb_valid && wb_ready == '1) begin
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (wb_store.mask[b])
          model.write((64'(wb_store.pa) & ~64'h7) + 64'(b), wb_store.data[b], cycle);
      end
      if (stores.exists(
              int'(wb_store.sq_id)
          ) && stores[int'(wb_store.sq_id)].left_at == Never) begin
        stores[int'(wb_store.sq_id)].left_at = cycle;
      end
      count_wb++;
    end

    // Fills become due
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_FILL && mshr[m].due <= cycle) begin
        mshr[m].state = M_PRESENT;
        fill_order.push_back(m);
      end
    end

    // DTLB answer for the µops now in E2
    for (int s = 0; s < Sides; s++) begin
      tlb_next[s] = '0;
      tlb_next_ok[s] = 1'b0;
      if (e2_valid[s]) begin
        tlb_next[s].pa = PA_W'(translate(e2_uop[s].va));
        if (tlb_inject && !st_e2[s].twin && e2_uop[s].kind == UOP_LOAD && !results.exists(
                int'(e2_uop[s].lq_id)
            ) && $urandom_range(
                99
            ) < 3) begin
          tlb_next[s].miss = 1'b1;
        end else begin
          tlb_next[s].hit = 1'b1;
          tlb_next_ok[s]  = 1'b1;
        end
      end
    end

    // Advance the expected pipeline
    for (int s = 0; s < Sides; s++) begin
      next_e2[s] = '{default: 0};
      if (grants[s] == 1 && !killed(granted[s])) begin
        next_e2[s].valid = 1'b1;
        next_e2[s].twin = granted_twin[s];
        next_e2[s].uop = granted[s];
        next_e2[s].e2_cycle = cycle + 1;
      end
      st_e4[s] = (st_e3[s].valid && !killed(st_e3[s].uop)) ? st_e3[s] : '{default: 0};
      st_e3[s] = (st_e2[s].valid && !killed(st_e2[s].uop)) ? st_e2[s] : '{default: 0};
      if (st_e3[s].valid) begin
        st_e3[s].tlb_ok = tlb_next_ok[s];
        st_e3[s].pa = longint'(tlb_next[s].pa);
      end
      st_e2[s] = next_e2[s];
    end

    if (flush_now) apply_flush();

    // Parked loads replay when due, in the bank of their LQ index
    for (int i = 0; i < parked.size(); i++) begin
      if (parked[i].due <= cycle) begin
        int s;
        s = side_of_lq(parked[i].uop.lq_id);
        lq_q[s].push_back(parked[i].uop);
        lq_wake_q[s].push_back(1'b0);
        parked.delete(i);
        i--;
      end
    end

    // Executed stores commit in order
    if (commit_q.size() > 0 && commit_q[0].due <= cycle && !hold_commits) begin
      wb_q.push_back(commit_q[0].store);
      void'(commit_q.pop_front());
    end

    // Send the next store only when both write buffers have credit for it
    begin
      int unsigned in_flight;
      in_flight = wb_next_have ? 1 : 0;
      wb_next_have = 1'b0;
      if (wb_q.size() > 0 && wb_credit[0] > in_flight && wb_credit[1] > in_flight) begin
        wb_next = wb_q.pop_front();
        wb_next_have = 1'b1;
      end
    end

    allow_last = slot_allow;
  endtask

  // Cycle engine: drive before the edge, then sample
  initial begin
    forever begin
      @(negedge clk_i);
      drive();
      #1;
      sample ();
      cycle++;
      if (cycle > CycleLimit) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  function automatic bit drained();
    bit busy;
    busy = twin_q.size() > 0 || parked.size() > 0 || waiters.size() > 0 || probe_q.size() > 0 ||
        probe_flight.size() > 0 || fill_order.size() > 0 || handed.size() > 0 ||
        commit_q.size() > 0 || wb_q.size() > 0 || wb_next_have;
    for (int s = 0; s < Sides; s++) begin
      busy |= issue_q[s].size() > 0 || reroute_q[s].size() > 0 || lq_q[s].size() > 0 ||
          sq_q[s].size() > 0 || st_e2[s].valid || st_e3[s].valid || st_e4[s].valid;
    end
    for (int m = 0; m < Mshrs; m++) if (mshr[m].state != M_FREE) busy = 1'b1;
    return !busy;
  endfunction

  task automatic wait_drained(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!drained()) begin
      step();
      waited++;
      if (waited > limit) begin
        $fatal(1, "%s: traffic not drained after %0d cycles (twin %0d parked %0d waiters %0d)",
               what, limit, twin_q.size(), parked.size(), waiters.size());
      end
    end
  endtask

  // Issue one load on both ports and wait for its data, replaying through misses
  task automatic twin_load(longint unsigned va, output result_t result);
    csl_uop_t uop;
    int key;
    int unsigned waited;
    uop = make_load(va, SIZE_D, 1'b0);
    key = int'(uop.lq_id);
    results[key] = '{default: 0};
    twin_q.push_back(uop);
    waited = 0;
    while (!results[key].done) begin
      step();
      if (++waited > 3000) $fatal(1, "twin load of %h never completed", va);
    end
    result = results[key];
    results.delete(key);
  endtask

  // Issue one load on one port and wait for its data
  task automatic side_load(int s, longint unsigned va, output result_t result);
    csl_uop_t uop;
    int key;
    int unsigned waited;
    uop = make_load(va, SIZE_D, 1'b0);
    key = int'(uop.lq_id);
    results[key] = '{default: 0};
    issue_q[s].push_back(uop);
    waited = 0;
    while (!results[key].done) begin
      step();
      if (++waited > 3000) $fatal(1, "load of %h on bank %0d never completed", va, Lower + s);
    end
    result = results[key];
    results.delete(key);
  endtask

  task automatic commit_store(csl_store_commit_t store);
    wb_q.push_back(store);
    while (wb_q.size() > 0 || wb_next_have) step();
  endtask

  // Directed: twin loads miss together, merge into one MSHR and then hit together
  task automatic test_twin();
    result_t result;
    $display("test twin: one load on both ports of the pair, cold and then cached");
    for (int round = 0; round < 6; round++) begin
      longint unsigned va;
      va = line_va(round % 4, 0, round % 3) | 64'((round % 8) << 3);
      twin_load(va, result);
      if (!result.seen[0] || !result.seen[1] || result.first_hit[0] || result.first_hit[1]) begin
        $fatal(1, "test twin: cold line %h seen %b hit %b, expected a miss in both banks", va, {
               result.seen[1], result.seen[0]}, {result.first_hit[1], result.first_hit[0]});
      end
      twin_load(va, result);
      if (!result.first_hit[0] || !result.first_hit[1]) begin
        $fatal(1, "test twin: filled line %h hit %b, expected a hit in both banks", va, {
               result.first_hit[1], result.first_hit[0]});
      end
    end
    wait_drained(500, "test twin");
    $display("test twin: 6 lines missed in both banks and then hit in both");
  endtask

  // Directed: more lines than ways in one set, swept through both banks
  task automatic test_replacement();
    result_t result;
    int unsigned misses;
    $display("test replacement: six lines of one set, swept twice on both ports");
    misses = 0;
    for (int page = 0; page < 6; page++) twin_load(line_va(page, 0, 3), result);
    for (int sweep = 0; sweep < 2; sweep++) begin
      for (int place = 0; place < 6; place++) begin
        twin_load(line_va(5 - place, 0, 3) | 64'(sweep << 3), result);
        if (!result.first_hit[0]) misses++;
      end
    end
    wait_drained(500, "test replacement");
    $display("test replacement: %0d of 12 twin loads missed, the same in both banks", misses);
    if (misses == 0 || misses == 12)
      $fatal(1, "test replacement: the sweep did not mix hits and misses");
  endtask

  // Directed: committed stores reach both banks while one bank has no idle slot
  task automatic test_write_buffer();
    result_t result;
    logic [63:0] data[8];
    $display("test write buffer: stores to cached lines while the lower bank is busy");
    for (int i = 0; i < 8; i++) twin_load(line_va(i % 4, 0, i / 4), result);
    issue_stream[0] = 1'b1;
    for (int i = 0; i < 200; i++) issue_q[0].push_back(make_load(line_va(0, 0, 0), SIZE_D, 1'b0));
    step(4);
    for (int i = 0; i < 8; i++) begin
      data[i] = {$urandom(), $urandom()};
      commit_store(store_at(
                   line_va(i % 4, 0, i / 4) | 64'h10, 8'hFF, data[i], sq_id_t'(next_sq - 8'd120)));
    end
    for (int i = 0; i < 8; i++) begin
      side_load(1, line_va(i % 4, 0, i / 4) | 64'h10, result);
      if (result.data !== data[i]) begin
        $fatal(1, "test write buffer: upper bank read %h, store %h", result.data, data[i]);
      end
    end
    issue_q[0].delete();
    issue_stream[0] = 1'b0;
    for (int i = 0; i < 8; i++) begin
      side_load(0, line_va(i % 4, 0, i / 4) | 64'h10, result);
      if (result.data !== data[i]) begin
        $fatal(1, "test write buffer: lower bank read %h, store %h", result.data, data[i]);
      end
      twin_load(line_va(i % 4, 0, i / 4) | 64'h10, result);
    end
    wait_drained(500, "test write buffer");
    $display("test write buffer: 8 stores read back through both banks");
  endtask

  // Directed: a probe takes both banks and invalidates the line in both
  task automatic test_probe();
    result_t result;
    $display("test probe: remote writes to lines cached in both banks");
    for (int round = 0; round < 6; round++) begin
      longint unsigned va, line;
      int probes_before;
      va   = line_va(4 + round % 2, 0, round % 3) | 64'h28;
      line = translate(va) >> LINE_OFFSET_W;
      twin_load(va, result);
      twin_load(va, result);
      if (!result.first_hit[0] || !result.first_hit[1]) $fatal(1, "test probe: line not cached");
      probes_before = probes_done;
      remote_write(line);
      if (round % 2 == 1) begin
        probe_q.push_back('{kind: 0, m: -1, line: line ^ 64'h100, alias_bits: 0, slot: 0});
        probe_q.push_back('{kind: 0, m: -1, line: line, alias_bits: 1, slot: 0});
      end
      while (probe_q.size() > 0 || probe_flight.size() > 0) step();
      if (probes_done - probes_before != ((round % 2 == 1) ? 3 : 1)) begin
        $fatal(1, "test probe: %0d probes acknowledged", probes_done - probes_before);
      end
      twin_load(va, result);
      if (result.first_hit[0] || result.first_hit[1]) begin
        $fatal(1, "test probe: line %h hit %b after its probe", line, {result.first_hit[1],
                                                                       result.first_hit[0]});
      end
      side_load(round % 2, va, result);
      if (!result.first_hit[round%2]) $fatal(1, "test probe: line not cached after the refill");
    end
    wait_drained(500, "test probe");
    $display("test probe: 6 lines invalidated in both banks, %0d cycles from slot to done",
             probe_latency);
  endtask

  // Directed: pair-issued stores forward from both STB1s until they commit
  task automatic test_pair_store();
    result_t result;
    $display("test pair store: stores to absent lines forward on both ports");
    for (int round = 0; round < 8; round++) begin
      longint unsigned va;
      csl_uop_t store;
      va = line_va(round % 4, 1, 2) | 64'(round << 3);
      store = make_store(va, 8'hFF, 1'b0);
      hold_commits = 1'b1;
      twin_q.push_back(store);
      while (twin_q.size() > 0) step();
      step(2);
      side_load(round % 2, va, result);
      if (!result.first_hit[round%2] || result.data !== store.data) begin
        $fatal(1, "test pair store: bank %0d read %h hit %0d, store %h", Lower + round % 2,
               result.data, result.first_hit[round%2], store.data);
      end
      side_load(1 - round % 2, va, result);
      if (!result.first_hit[1-round%2] || result.data !== store.data) begin
        $fatal(1, "test pair store: bank %0d read %h hit %0d, store %h", Lower + 1 - round % 2,
               result.data, result.first_hit[1-round%2], store.data);
      end
      hold_commits = 1'b0;
      wait_drained(500, "test pair store");
      twin_load(va, result);
      if (result.data !== store.data) $fatal(1, "test pair store: committed store lost");
    end
    $display("test pair store: 8 stores forwarded in both banks");
  endtask

  // Directed: a store accepted on one port alone is in the STB1 of that bank only
  task automatic test_store_alone();
    result_t result;
    $display("test store alone: stores issued on one port, loads on both");
    for (int round = 0; round < 8; round++) begin
      longint unsigned va;
      csl_uop_t store;
      int own;
      own = round % 2;
      va = line_va(round % 4, 1, 4 + 2 * (round / 4)) | 64'(round << 3);
      store = make_store(va, 8'hFF, 1'b0);
      hold_commits = 1'b1;
      issue_q[own].push_back(store);
      while (issue_q[own].size() > 0) step();
      step(2);
      side_load(own, va, result);
      if (!result.first_hit[own] || result.data !== store.data) begin
        $fatal(1, "test store alone: bank %0d read %h hit %0d, store %h", Lower + own, result.data,
               result.first_hit[own], store.data);
      end
      side_load(1 - own, va, result);
      if (result.first_hit[1-own] || result.first_stb1[1-own] != 0) begin
        $fatal(1, "test store alone: bank %0d took STB1 bytes %b and hit %0d on an absent line",
               Lower + 1 - own, result.first_stb1[1-own], result.first_hit[1-own]);
      end
      hold_commits = 1'b0;
      wait_drained(500, "test store alone");
      twin_load(va, result);
      if (result.data !== store.data) $fatal(1, "test store alone: committed store lost");
    end
    $display("test store alone: 8 stores forwarded only in their own bank");
  endtask

  // Directed: a pair copy whose store STB2 no longer holds uncommitted writes no STB1 entry
  task automatic test_late_copy();
    result_t result;
    $display("test late copy: the upper bank drops the copy of a committed store");
    for (int round = 0; round < 4; round++) begin
      longint unsigned va;
      csl_uop_t store;
      va = line_va(round, 1, 8) | 64'(round << 3);
      store = make_store(va, 8'hFF, 1'b0);
      hold_commits = 1'b1;
      copy_live = 2'b01;
      twin_q.push_back(store);
      while (twin_q.size() > 0) step();
      step(2);
      copy_live = '1;
      side_load(0, va, result);
      if (!result.first_hit[0] || result.data !== store.data) begin
        $fatal(1, "test late copy: bank %0d read %h hit %0d, store %h", Lower, result.data,
               result.first_hit[0], store.data);
      end
      side_load(1, va, result);
      if (result.first_hit[1] || result.first_stb1[1] != 0) begin
        $fatal(1, "test late copy: bank %0d took STB1 bytes %b and hit %0d on an absent line",
               Lower + 1, result.first_stb1[1], result.first_hit[1]);
      end
      hold_commits = 1'b0;
      wait_drained(500, "test late copy");
      twin_load(va, result);
      if (result.data !== store.data) $fatal(1, "test late copy: committed store lost");
    end
    $display("test late copy: 4 copies dropped, their stores forwarded in the lower bank");
  endtask

  // Directed: every source waits, on both banks at once
  task automatic test_priority();
    longint granted[Sides][string];
    string names[6];
    longint start;
    int m;
    names = '{"wake", "fill", "probe", "lq", "sq", "reroute"};
    $display("test priority: fill, woken loads, probe, reroutes, replays on both banks at once");
    wait_drained(500, "test priority");
    hold_sources = 1'b1;
    for (int s = 0; s < Sides; s++) begin
      lq_q[s].push_back(make_load(line_va(1, 0, 0), SIZE_D, 1'b0));
      lq_wake_q[s].push_back(1'b1);
      lq_q[s].push_back(make_load(line_va(2, 0, 0), SIZE_D, 1'b0));
      lq_wake_q[s].push_back(1'b0);
      reroute_q[s].push_back(make_load(line_va(1, 0, 1), SIZE_D, 1'b0));
      sq_q[s].push_back(make_store(line_va(2, 0, 1), 8'hFF, 1'b1));
    end
    probe_q.push_back('{kind: 0, m: -1, line: translate(line_va(3, 0, 5)) >> 6, alias_bits: 0,
                      slot: 0});
    m = free_mshr();
    mshr[m].line = translate(line_va(5, 0, 5)) >> LINE_OFFSET_W;
    mshr[m].alias_bits = 0;
    mshr[m].error = 1'b0;
    mshr[m].data = model.line_now(mshr[m].line);
    mshr[m].state = M_PRESENT;
    fill_order.push_back(m);
    step();
    hold_sources = 1'b0;
    start = cycle;
    while (granted[0].size() < 6 || granted[1].size() < 6) begin
      @(negedge clk_i);
      #2;
      for (int s = 0; s < Sides; s++) begin
        if (lq_replay_ready[s] && lq_replay_wake[s]) granted[s]["wake"] = cycle - 1;
        if (lq_replay_ready[s] && !lq_replay_wake[s]) granted[s]["lq"] = cycle - 1;
        if (fill_ready[s]) granted[s]["fill"] = cycle - 1;
        if (probe_ready[s]) granted[s]["probe"] = cycle - 1;
        if (reroute_pop[s]) granted[s]["reroute"] = cycle - 1;
        if (sq_replay_ready[s]) granted[s]["sq"] = cycle - 1;
      end
      if (cycle - start > 50) $fatal(1, "test priority: sources not served");
    end
    foreach (names[i]) begin
      $display("  %-8s granted in cycle %0d on bank %0d and %0d on bank %0d", names[i],
               granted[0][names[i]] - start, Lower, granted[1][names[i]] - start, Lower + 1);
    end

    // The fill reserves its two slots a cycle ahead, so the woken load takes the first slot and
    // fill ready comes with the write. Both replays have aged by the fourth slot.
    for (int s = 0; s < Sides; s++) begin
      if (!(granted[s]["wake"] - start == 0 && granted[s]["fill"] - start == 3 &&
            granted[s]["probe"] - start == 3 && granted[s]["lq"] - start == 4 &&
            granted[s]["sq"] - start == 5 && granted[s]["reroute"] - start == 6)) begin
        $fatal(1, "test priority: bank %0d order differs from wake, fill, probe, LQ, STB2, reroute",
               Lower + s);
      end
    end
    wait_drained(500, "test priority");
  endtask

  // Random traffic from every source
  task automatic test_random(int unsigned cycles, bit with_reset);
    $display("test random: %0d cycles", cycles);
    tlb_inject = 1'b1;
    for (int unsigned t = 0; t < cycles; t++) begin
      if (twin_q.size() < 2 && $urandom_range(99) < 25) begin
        twin_q.push_back(($urandom_range(99) < 70) ? random_load() : make_store(
                         store_granule(), random_mask(), 1'b0));
      end
      for (int s = 0; s < Sides; s++) begin
        if (issue_q[s].size() < 3 && $urandom_range(99) < 40) issue_q[s].push_back(random_load());
        if (reroute_q[s].size() < 2 && $urandom_range(99) < 5) begin
          reroute_q[s].push_back(random_load());
        end
      end
      if ($urandom_range(99) < 2) begin
        csl_uop_t store;
        store = make_store(line_va(1, 1, 1), random_mask(), 1'b1);
        if (sq_q[int'(store.sq_id[0])].size() < 2) sq_q[int'(store.sq_id[0])].push_back(store);
      end
      if (wb_q.size() < 2 && $urandom_range(99) < 12) wb_q.push_back(random_store());
      if ($urandom_range(999) < 4) begin
        longint unsigned line;
        line = translate(line_va(4 + $urandom_range(1), 0, random_index())) >> LINE_OFFSET_W;
        if (find_mshr(line) < 0 && !remote_pending.exists(line)) remote_write(line);
      end
      if ($urandom_range(999) < 3) begin
        probe_q.push_back('{kind: 0, m: -1, alias_bits: random_alias() & 1, slot: 0,
                          line:
                          translate
                          (
                              line_va($urandom_range(LocalPages - 1), 0, random_index())
                          ) >>
                          LINE_OFFSET_W
                          });
      end
      if ($urandom_range(999) < 3 && !flush_now) begin
        flush_cur.lq_id = next_lq;
        flush_cur.sq_id = next_sq;
        for (int k = 0; k < int'($urandom_range(3)); k++) begin
          flush_cur.sq_id = (flush_cur.sq_id[SQ_IDX_W-1:0] == 0) ?
              {~flush_cur.sq_id[SQ_ID_W-1], SQ_IDX_W'(Cfg.stb2_entries - 1)} : flush_cur.sq_id - 1;
        end
        for (int k = 0; k < int'($urandom_range(4)); k++) begin
          flush_cur.lq_id = (flush_cur.lq_id[LQ_IDX_W-1:0] == 0) ?
              {~flush_cur.lq_id[LQ_ID_W-1], LQ_IDX_W'(Cfg.lq_entries - 1)} : flush_cur.lq_id - 1;
        end
        flush_now = 1'b1;
      end
      if (with_reset && t == cycles / 2) reset_midway();
      if (t % 5000 == 0) begin
        $display("  cycle %0d: twin loads %0d (hits %0d) twin stores %0d fills %0d probes %0d",
                 cycle, count_twin_loads, count_twin_hits, count_twin_stores, count_fills,
                 count_probes);
      end
      step();
    end
    tlb_inject = 1'b0;
    wait_drained(5000, "test random");
  endtask

  task automatic clear_state();
    for (int s = 0; s < Sides; s++) begin
      issue_q[s].delete();
      reroute_q[s].delete();
      lq_q[s].delete();
      lq_wake_q[s].delete();
      sq_q[s].delete();
      st_e2[s] = '{default: 0};
      st_e3[s] = '{default: 0};
      st_e4[s] = '{default: 0};
      tlb_next[s] = '0;
      tlb_next_ok[s] = 1'b0;
      issue_stream[s] = 1'b0;
      slot_used_hist[s] = '0;
    end
    twin_q.delete();
    parked.delete();
    waiters.delete();
    fill_order.delete();
    handed.delete();
    probe_q.delete();
    probe_flight.delete();
    commit_q.delete();
    wb_q.delete();
    wb_next_have = 1'b0;
    flush_now = 1'b0;
    remote_pending.delete();
    l2_alias.delete();
    installed_at.delete();
    removed_at.delete();
    results.delete();
    foreach (stores[key]) if (stores[key].left_at == Never) stores[key].left_at = cycle;
    for (int m = 0; m < Mshrs; m++) mshr[m].state = M_FREE;
  endtask

  // Reset in mid-traffic, then an access on every bank port in the first cycle after it
  task automatic reset_midway();
    int key[Sides];
    int unsigned waited;
    $display("  reset in mid-traffic at cycle %0d", cycle);
    @(posedge clk_i);
    #2 rst_ni = 1'b0;
    clear_state();
    step(3);
    #2 rst_ni = 1'b1;
    count_resets++;
    for (int s = 0; s < Sides; s++) begin
      csl_uop_t uop;
      do
      uop = make_load(line_va(s, 0, 0) | 64'h8, SIZE_D, 1'b0);
      while (side_of_lq(
          uop.lq_id
      ) != s);
      key[s] = int'(uop.lq_id);
      results[key[s]] = '{default: 0};
      lq_q[s].push_back(uop);
      lq_wake_q[s].push_back(1'b0);
    end
    probe_q.push_back('{kind: 0, m: -1, alias_bits: 0, slot: 0,
                      line: translate(line_va(1, 0, 0)) >> LINE_OFFSET_W});
    wb_q.push_back(random_store());
    waited = 0;
    while (!results[key[0]].done || !results[key[1]].done) begin
      step();
      if (++waited > 2000) $fatal(1, "reset: the loads of the first cycle never completed");
    end
    for (int s = 0; s < Sides; s++) begin
      if (results[key[s]].first_hit[s]) begin
        $fatal(1, "reset: bank %0d hit in its first access after reset", Lower + s);
      end
      results.delete(key[s]);
    end
    count_first_cycle++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    void'($urandom(seed));
    model = new(seed);
    $display("csl_dbank pair unit test, banks %0d and %0d, seed %0d", Lower, Lower + 1, seed);
    cycle = 0;
    next_lq = '0;
    next_sq = '0;
    tlb_inject = 1'b0;
    fill_delay_max = 12;
    hold_sources = 1'b0;
    hold_commits = 1'b0;
    trace = $test$plusargs("trace");
    probe_latency = -1;
    flush_cur = '0;
    clear_state();
    step(4);
    @(negedge clk_i);
    rst_ni = 1'b1;
    step(2);

    test_twin();
    test_replacement();
    test_write_buffer();
    test_probe();
    test_pair_store();
    test_store_alone();
    test_late_copy();
    test_priority();
    test_random(random_cycles, 1'b1);

    $display("counts: twin loads %0d (hits %0d, misses %0d), twin stores %0d", count_twin_loads,
             count_twin_hits, count_twin_misses, count_twin_stores);
    $display("counts: hits %0d misses %0d fills %0d (errors %0d) probes %0d stores %0d",
             count_hits, count_misses, count_fills, count_fill_errors, count_probes, count_wb);
    $display("counts: STB1 bytes %0d, resets %0d with first-cycle loads %0d", count_stb1_bytes,
             count_resets, count_first_cycle);
    $display("counts: fills %0d and probes %0d offered while one bank had its slot taken",
             count_fill_partner_busy, count_probe_partner_busy);
    $display("counts: flushes %0d", count_flushes);
    if (count_twin_hits == 0 || count_twin_misses == 0 || count_twin_stores == 0 ||
        count_fill_errors == 0 || count_stb1_bytes == 0 || count_first_cycle == 0 ||
        count_fill_partner_busy == 0 || count_probe_partner_busy == 0 || count_flushes == 0) begin
      $fatal(1, "a count that the checks rely on stayed at zero");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
