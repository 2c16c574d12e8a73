// Cache bank unit testbench

module csl_dbank_tb;
  import csl_pkg::*;
  import csl_dbank_ref_pkg::*;
  import csl_stb1_ref_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int unsigned Bank = 2;
  localparam int unsigned Mshrs = 4;
  localparam int unsigned LocalPages = 4;
  localparam int unsigned Pages = 6;
  localparam int unsigned RandomCycles = 40000;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // Bank ports
  logic slot_allow_o;
  logic e1_valid_i;
  csl_uop_t e1_uop_i;
  logic reroute_valid_i;
  csl_uop_t reroute_uop_i;
  logic reroute_pop_o;
  logic lq_replay_valid_i;
  csl_uop_t lq_replay_uop_i;
  logic lq_replay_wake_i;
  logic lq_replay_ready_o;
  logic sq_replay_valid_i;
  csl_uop_t sq_replay_uop_i;
  logic sq_replay_ready_o;
  logic fill_valid_i;
  csl_fill_t fill_i;
  logic fill_ready_o;
  logic fill_done_o;
  logic probe_valid_i;
  csl_probe_t probe_i;
  logic probe_ready_o;
  logic probe_done_o;
  logic read_sent_valid_i;
  line_t read_sent_line_i;
  logic [ALIAS_W-1:0] read_sent_alias_i;
  logic wb_valid_i;
  csl_store_commit_t wb_i;
  logic wb_ready_o;
  logic e2_valid_o;
  csl_uop_t e2_uop_o;
  csl_tlb_rsp_t tlb_rsp_i;
  csl_e3_t e3_o;
  csl_e4_t e4_o;
  logic flush_valid_i;
  csl_flush_t flush_i;
  logic stb1_purge_i;

  csl_dbank #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_allow_o     (slot_allow_o),
      .e1_valid_i       (e1_valid_i),
      .e1_uop_i         (e1_uop_i),
      .reroute_valid_i  (reroute_valid_i),
      .reroute_uop_i    (reroute_uop_i),
      .reroute_pop_o    (reroute_pop_o),
      .lq_replay_valid_i(lq_replay_valid_i),
      .lq_replay_uop_i  (lq_replay_uop_i),
      .lq_replay_wake_i (lq_replay_wake_i),
      .lq_replay_ready_o(lq_replay_ready_o),
      .sq_replay_valid_i(sq_replay_valid_i),
      .sq_replay_uop_i  (sq_replay_uop_i),
      .sq_replay_ready_o(sq_replay_ready_o),
      .fill_valid_i     (fill_valid_i),
      .fill_i           (fill_i),
      .fill_ready_o     (fill_ready_o),
      .fill_done_o      (fill_done_o),
      .probe_valid_i    (probe_valid_i),
      .probe_i          (probe_i),
      .probe_ready_o    (probe_ready_o),
      .probe_done_o     (probe_done_o),
      .read_sent_valid_i(read_sent_valid_i),
      .read_sent_line_i (read_sent_line_i),
      .read_sent_alias_i(read_sent_alias_i),
      .wb_valid_i       (wb_valid_i),
      .wb_i             (wb_i),
      .wb_ready_o       (wb_ready_o),
      .e2_valid_o       (e2_valid_o),
      .e2_uop_o         (e2_uop_o),
      .tlb_rsp_i        (tlb_rsp_i),
      .e3_o             (e3_o),
      .e4_o             (e4_o),
      .flush_valid_i    (flush_valid_i),
      .flush_i          (flush_i),
      .stb1_purge_i     (stb1_purge_i),
      .copy_live_i      (1'b1),
      .map_request_i    (MAP_FULL),
      .fence_freeze_i   (1'b0),
      .fence_clear_i    (1'b0),
      .uop_idle_o       (),
      .idle_o           (),
      .pair_active_i    (1'b0),
      .pair_i           ('0),
      .pair_o           ()
  );

  csl_dbank_ref model;
  csl_stb1_ref stb1_model;
  bit stb1_purge_now;
  int unsigned cover_stb1_bytes, cover_stb1_only, cover_stb1_mixed, cover_stb1_partial_miss;
  int unsigned cover_skip, cover_nfs, cover_stb1_leave;
  int unsigned seed;
  longint cycle;

  // Address map: page k has four virtual aliases and one physical page
  function automatic longint unsigned page_va(int unsigned page, int unsigned alias_bits);
    return ((64'h40 + 64'(page)) << 14) | (64'(alias_bits) << 12);
  endfunction

  function automatic longint unsigned line_va(int unsigned page, int unsigned alias_bits,
                                              int unsigned index);
    return page_va(page, alias_bits) | (64'(index) << 8) | (64'(Bank) << 6);
  endfunction

  function automatic longint unsigned page_pa(int unsigned page);
    return (64'h2000 + 64'(page)) << 12;
  endfunction

  function automatic longint unsigned translate(longint unsigned va);
    longint unsigned page;
    page = (va >> 14) - 64'h40;
    return page_pa(int'(page)) | (va & 64'hFFF);
  endfunction

  function automatic int unsigned alias_of_va(longint unsigned va);
    return int'((va >> 12) & 3);
  endfunction

  function automatic int unsigned random_index();
    int unsigned pick;
    pick = $urandom_range(2);
    return (pick == 2) ? 5 : pick;
  endfunction

  function automatic int unsigned random_alias();
    return ($urandom_range(99) < 70) ? 0 : $urandom_range(3);
  endfunction

  // Identifiers in program order
  lq_id_t next_lq;
  sq_id_t next_sq;

  function automatic csl_uop_t make_load(longint unsigned va, mem_size_e size, logic is_unsigned,
                                         logic skip_stb1 = 1'b0);
    csl_uop_t uop;
    int unsigned bytes;
    uop = '0;
    bytes = 1 << int'(size);
    uop.kind = UOP_LOAD;
    uop.size = size;
    uop.is_unsigned = is_unsigned;
    uop.va = va;
    uop.mask = GRANULE_BYTES'(((1 << bytes) - 1) << (va & 7));
    uop.skip_stb1 = skip_stb1;
    uop.lq_id = next_lq;
    uop.sq_id = next_sq;
    next_lq = lq_inc(next_lq, Cfg.lq_entries);
    return uop;
  endfunction

  function automatic csl_uop_t random_load(int unsigned first_page, int unsigned pages);
    mem_size_e size;
    int unsigned bytes;
    longint unsigned va;
    size  = mem_size_e'($urandom_range(3));
    bytes = 1 << int'(size);
    if ($urandom_range(99) < 30) begin
      va = store_granule() | 64'($urandom_range(8 - bytes));
    end else begin
      va = line_va(first_page + $urandom_range(pages - 1), random_alias(), random_index()) |
          (64'($urandom_range(7)) << 3) | 64'($urandom_range(8 - bytes));
    end
    return make_load(va, size, 1'($urandom_range(1)), $urandom_range(99) < 10);
  endfunction

  function automatic csl_uop_t make_store(longint unsigned va, logic [7:0] mask = 8'hFF,
                                          logic nfs = 1'b0);
    csl_uop_t uop;
    uop = '0;
    uop.kind = UOP_STORE;
    uop.size = SIZE_D;
    uop.va = va;
    uop.mask = mask;
    uop.nfs = nfs;
    uop.data = {$urandom(), $urandom()};
    uop.lq_id = next_lq;
    uop.sq_id = stb2_alloc(store_at(va, mask, uop.data, 1'b0), 1'b0);
    return uop;
  endfunction

  // Granules shared by the random stores and loads
  function automatic longint unsigned store_granule();
    return line_va($urandom_range(3), 0, $urandom_range(1)) | (64'($urandom_range(1)) << 3);
  endfunction

  function automatic csl_uop_t random_store_uop();
    return make_store(
        store_granule(),
        ($urandom_range(
            2
        ) == 0) ? 8'hFF : 8'($urandom_range(
            1, 255
        )),
        $urandom_range(
            99) < 15
    );
  endfunction

  function automatic csl_uop_t make_return();
    csl_uop_t uop;
    uop = '0;
    uop.kind = UOP_RETURN;
    uop.size = SIZE_D;
    uop.va = line_va(0, 0, 0);
    uop.data = {$urandom(), $urandom()};
    uop.lq_id = next_lq;
    uop.sq_id = next_sq;
    uop.split = 1'b1;
    next_lq = lq_inc(next_lq, Cfg.lq_entries);
    return uop;
  endfunction

  // Source queues
  csl_uop_t issue_q[$];
  csl_uop_t reroute_q[$];
  csl_uop_t lq_q[$];
  logic lq_wake_q[$];
  csl_uop_t sq_q[$];
  typedef struct {
    csl_uop_t uop;
    longint   due;
  } delayed_t;
  delayed_t walk_q[$];
  bit hold_sources;
  bit issue_stream;
  bit allow_last;

  // Pipeline expectation
  typedef struct {
    logic                          valid;
    csl_uop_t                      uop;
    longint                        e2_cycle;
    logic                          tlb_ok;
    longint                        pa;
    logic                          hit;
    bit                            searched;
    search_t                       search;
    logic [GRANULE_BYTES-1:0]      stb1_mask;
    logic [GRANULE_BYTES-1:0][7:0] stb1_data;
  } stage_t;
  stage_t st_e2, st_e3, st_e4;
  csl_tlb_rsp_t tlb_next;
  logic tlb_next_ok;
  longint tlb_next_pa;

  // Results of loads by identifier
  typedef struct {
    bit done;
    bit first_seen;
    bit first_hit;
    int accesses;
    logic [XLEN-1:0] data;
    longint e1_cycle;
    longint data_cycle;
  } result_t;
  result_t results[int];

  // Miss handling and the L2
  typedef enum int {
    M_FREE,
    M_PROBE,
    M_SEND,
    M_ARMED,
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
    bit remote_write;
    bit store_at_send;
    bit error;
    csl_store_commit_t store;
    logic [LINE_BYTES-1:0][7:0] data;
  } mshr_t;
  mshr_t mshr[Mshrs];
  typedef struct {
    int m;
    csl_uop_t uop;
  } waiter_t;
  waiter_t waiters[$];
  int fill_order[$];
  bit inject;
  int unsigned fill_delay_max;

  // Probes: kind 0 plain, 1 for an MSHR, 2 remote write
  typedef struct {
    int kind;
    int m;
    longint unsigned line;
    int unsigned alias_bits;
  } probe_t;
  probe_t probe_q[$];
  probe_t probe_flight[$];
  longint absent_from[longint unsigned];
  bit remote_pending[longint unsigned];
  int probes_done;

  // Committed stores
  bit wb_have;
  csl_store_commit_t wb_cur;
  csl_store_commit_t wb_q[$];
  longint wb_offered;
  int wb_stall_max;

  // STB2 side. A store holds its SQ id from dispatch until it leaves for the write buffer or a
  // flush removes it, and stores leave in program order, so no STB1 entry outlives its SQ id.
  typedef struct {
    sq_id_t            sq_id;
    bit                executed;
    longint            ready_cycle;
    bit                committed;
    csl_store_commit_t out;
  } stb2_entry_t;
  stb2_entry_t stb2_q[$];
  int unsigned stb2_peak;
  int unsigned cover_stb2_full;

  function automatic int stb2_index(sq_id_t sq_id);
    foreach (stb2_q[i]) if (stb2_q[i].sq_id == sq_id) return i;
    return -1;
  endfunction

  function automatic bit stb2_full();
    return stb2_q.size() >= Cfg.stb2_entries;
  endfunction

  // Allocate the next SQ id to a store, in program order
  function automatic sq_id_t stb2_alloc(csl_store_commit_t out, bit executed);
    stb2_entry_t entry;
    if (stb2_full()) $fatal(1, "cycle %0d: store dispatched into a full STB2", cycle);
    entry.sq_id = next_sq;
    entry.executed = executed;
    entry.ready_cycle = cycle;
    entry.committed = 1'b0;
    entry.out = out;
    entry.out.sq_id = next_sq;
    stb2_q.push_back(entry);
    if (stb2_q.size() > stb2_peak) stb2_peak = stb2_q.size();
    next_sq = sq_inc(next_sq, Cfg.stb2_entries);
    return entry.sq_id;
  endfunction

  // Commit every store up to this one, so that they leave in program order
  function automatic void commit_through(csl_store_commit_t store);
    int last;
    last = stb2_index(store.sq_id);
    if (last < 0)
      $fatal(1, "cycle %0d: commit of sq %h, which STB2 does not hold", cycle, store.sq_id);
    for (int i = 0; i <= last; i++) begin
      if (!stb2_q[i].committed) begin
        stb2_q[i].committed = 1'b1;
        wb_q.push_back(stb2_q[i].out);
      end
    end
  endfunction

  function automatic void commit_oldest();
    foreach (stb2_q[i]) begin
      if (!stb2_q[i].committed) begin
        commit_through(stb2_q[i].out);
        return;
      end
    end
  endfunction

  // A committed store leaves once it has executed and would have completed
  function automatic bit stb2_may_leave(sq_id_t sq_id);
    int i;
    i = stb2_index(sq_id);
    return i >= 0 && stb2_q[i].executed && cycle >= stb2_q[i].ready_cycle;
  endfunction

  // Remove the uncommitted stores that a flush removes
  function automatic void stb2_flush(sq_id_t point);
    for (int i = 0; i < stb2_q.size(); i++) begin
      if (!stb2_q[i].committed && !sq_entry_older(stb2_q[i].sq_id, point)) begin
        stb2_q.delete(i);
        i--;
      end
    end
  endfunction

  // Flush
  bit flush_now;
  csl_flush_t flush_cur;

  // Coverage
  int unsigned cover_hit, cover_miss, cover_fill, cover_probe, cover_wb, cover_flush;
  int unsigned cover_adjacent, cover_alias_look, cover_forced, cover_return, cover_tlb_miss;
  int unsigned reroute_wait_max;
  int unsigned cover_store_at_send;
  int unsigned cover_fill_error;
  int unsigned cover_purge;
  bit probe_at_fill;
  probe_t fill_probe;
  longint reroute_since;
  logic [2:0] op_last;
  logic [SET_W-1:0] set_last;
  logic [2:0] prev_op;
  logic [SET_W-1:0] prev_set;

  function automatic bit killed(csl_uop_t uop);
    if (!flush_now) return 1'b0;
    if (uop.kind == UOP_STORE) return !sq_entry_older(uop.sq_id, flush_cur.sq_id);
    return !lq_older(uop.lq_id, flush_cur.lq_id);
  endfunction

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

  // Open a miss, probing the old alias first as the L2 does
  function automatic void open_mshr(int m, longint unsigned line, int unsigned alias_bits,
                                    bit remote_write);
    mshr[m].line = line;
    mshr[m].alias_bits = alias_bits;
    mshr[m].remote_write = remote_write;
    mshr[m].store_at_send = 1'b0;
    mshr[m].error = 1'b0;
    mshr[m].due = cycle + longint'($urandom_range(1, 4));
    if (model.l1_alias.exists(line) && model.l1_alias[line] != alias_bits) begin
      probe_t probe;
      probe.kind = 1;
      probe.m = m;
      probe.line = line;
      probe.alias_bits = model.l1_alias[line];
      probe_q.push_back(probe);
      model.l1_alias.delete(line);
      mshr[m].state = M_PROBE;
    end else begin
      mshr[m].state = M_SEND;
    end
  endfunction

  function automatic bit line_armed(longint unsigned line);
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_ARMED && mshr[m].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_armed();
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_ARMED) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic csl_store_commit_t random_store(int unsigned page);
    csl_store_commit_t store;
    longint unsigned   va;
    va = line_va(page, random_alias(), random_index()) | (64'($urandom_range(7)) << 3);
    store = '0;
    store.pa = PA_W'(translate(va));
    store.alias_bits = ALIAS_W'(alias_of_va(va));
    store.mask = GRANULE_BYTES'($urandom_range(1, 255));
    store.data = {$urandom(), $urandom()};
    store.sq_id = stb2_alloc(store, 1'b1);
    return store;
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    int m_sent;
    e1_valid_i = 1'b0;
    e1_uop_i = '0;
    reroute_valid_i = 1'b0;
    reroute_uop_i = '0;
    lq_replay_valid_i = 1'b0;
    lq_replay_uop_i = '0;
    lq_replay_wake_i = 1'b0;
    sq_replay_valid_i = 1'b0;
    sq_replay_uop_i = '0;
    fill_valid_i = 1'b0;
    probe_valid_i = 1'b0;
    read_sent_valid_i = 1'b0;
    read_sent_line_i = '0;
    read_sent_alias_i = '0;
    wb_valid_i = 1'b0;
    flush_valid_i = flush_now;
    flush_i = flush_cur;
    stb1_purge_i = stb1_purge_now;
    tlb_rsp_i = tlb_next;
    if (!rst_ni) return;

    // Slot sources
    if (!hold_sources) begin
      if (allow_last && issue_q.size() > 0 && (issue_stream || $urandom_range(3) != 0)) begin
        e1_valid_i = 1'b1;
        e1_uop_i   = issue_q[0];
      end
      if (reroute_q.size() > 0) begin
        reroute_valid_i = 1'b1;
        reroute_uop_i   = reroute_q[0];
      end
      if (lq_q.size() > 0) begin
        lq_replay_valid_i = 1'b1;
        lq_replay_uop_i   = lq_q[0];
        lq_replay_wake_i  = lq_wake_q[0];
      end
      if (sq_q.size() > 0) begin
        sq_replay_valid_i = 1'b1;
        sq_replay_uop_i   = sq_q[0];
      end
    end

    // READ sent, one a cycle
    m_sent = -1;
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_ARMED && m_sent < 0) begin
        m_sent = m;
        mshr[m].state = M_SENT;
        read_sent_valid_i = 1'b1;
        read_sent_line_i = line_t'(mshr[m].line);
        read_sent_alias_i = ALIAS_W'(mshr[m].alias_bits);
      end
    end
    if (m_sent < 0 && $urandom_range(99) < 2 && inject) begin
      read_sent_valid_i = 1'b1;
      read_sent_line_i  = line_t'({$urandom(), $urandom()}) & ~line_t'(3) | line_t'((Bank + 1) & 3);
      read_sent_alias_i = ALIAS_W'($urandom_range(3));
    end

    // Arm the next READ one cycle ahead so a remote write can precede it
    if (!any_armed() && !hold_sources) begin
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr[m].state == M_SEND && mshr[m].due <= cycle && m != m_sent &&
            !(wb_have && (64'(wb_cur.pa) >> LINE_OFFSET_W) == mshr[m].line)) begin
          mshr[m].state = M_ARMED;
          break;
        end
      end
    end

    // Fill port
    if (fill_order.size() > 0 && !hold_sources) begin
      int m;
      m = fill_order[0];
      fill_valid_i = 1'b1;
      fill_i.mshr_id = mshr_id_t'(m);
      fill_i.line = line_t'(mshr[m].line);
      fill_i.set = csl_dbank_ref::line_set(mshr[m].line, mshr[m].alias_bits);
      fill_i.data = mshr[m].data;
      fill_i.error = mshr[m].error;
      mshr[m].state = M_PRESENT;
    end

    // Probe port
    if (probe_q.size() > 0 && !hold_sources) begin
      probe_valid_i = 1'b1;
      probe_i.line = line_t'(probe_q[0].line);
      probe_i.alias_bits = ALIAS_W'(probe_q[0].alias_bits);
    end

    // Committed stores, held for an armed READ of their line
    if (m_sent >= 0 && mshr[m_sent].store_at_send && !wb_have) begin
      if (stb2_q.size() == 0 || stb2_q[0].sq_id != mshr[m_sent].store.sq_id || wb_q.size() > 0)
        $fatal(1, "cycle %0d: store at READ sent is not the oldest in STB2", cycle);
      stb2_q[0].committed = 1'b1;
      wb_cur = mshr[m_sent].store;
      wb_have = 1'b1;
      mshr[m_sent].store_at_send = 1'b0;
    end
    if (!wb_have && wb_q.size() > 0 && stb2_may_leave(wb_q[0].sq_id)) begin
      wb_cur  = wb_q.pop_front();
      wb_have = 1'b1;
    end
    if (wb_have && !line_armed(64'(wb_cur.pa) >> LINE_OFFSET_W)) begin
      wb_valid_i = 1'b1;
      wb_i = wb_cur;
    end
  endtask

  // Check one byte-accurate load against the model
  task automatic check_load(stage_t st, logic [XLEN-1:0] data, logic [GRANULE_BYTES-1:0][7:0] raw);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (st.uop.mask[b] && st.stb1_mask[b]) begin
        if (raw[b] !== st.stb1_data[b]) begin
          $fatal(1, "cycle %0d: load lq %0d va %h byte %0d read %h, STB1 model %h", cycle,
                 st.uop.lq_id, st.uop.va, b, raw[b], st.stb1_data[b]);
        end
      end else if (st.uop.mask[b]) begin
        longint unsigned pa;
        pa = (64'(st.pa) & ~64'h7) + 64'(b);
        if (!model.load_byte_ok(pa, raw[b], st.e2_cycle)) begin
          $fatal(1, "cycle %0d: load lq %0d va %h byte %0d read %h, model %h or %h", cycle,
                 st.uop.lq_id, st.uop.va, b, raw[b], model.value_at(pa, st.e2_cycle - 1),
                 model.value_at(pa, st.e2_cycle));
        end
      end
    end
    if (!st.uop.split && data !== csl_dbank_ref::load_value(
            raw, st.uop.size, st.uop.is_unsigned, int'(st.uop.va[2:0])
        )) begin
      $fatal(1, "cycle %0d: load lq %0d size %0d offset %0d unsigned %0d data %h expected %h",
             cycle, st.uop.lq_id, st.uop.size, st.uop.va[2:0], st.uop.is_unsigned, data,
             csl_dbank_ref::load_value(raw, st.uop.size, st.uop.is_unsigned, int'(st.uop.va[2:0])));
    end
  endtask

  function automatic void park(csl_uop_t uop, int unsigned low, int unsigned high);
    delayed_t entry;
    entry.uop = uop;
    entry.due = cycle + longint'($urandom_range(low, high));
    walk_q.push_back(entry);
  endfunction

  // Handle a load seen in E3
  task automatic load_in_e3(ref stage_t st);
    longint unsigned line;
    int key;
    key = int'(st.uop.lq_id);
    if (results.exists(key) && st.tlb_ok) begin
      results[key].accesses++;
    end
    if (results.exists(key) && !results[key].first_seen && st.tlb_ok) begin
      results[key].first_seen = 1'b1;
      results[key].first_hit  = e3_o.hit;
    end
    if (!st.tlb_ok) begin
      if (e3_o.hit) $fatal(1, "cycle %0d: hit without a translation", cycle);
      cover_tlb_miss++;
      park(st.uop, 3, 20);
      return;
    end
    st.hit = e3_o.hit;
    line   = 64'(st.pa) >> LINE_OFFSET_W;
    if ((st.uop.mask & ~st.stb1_mask) == 0) begin
      if (!e3_o.hit)
        $fatal(1, "cycle %0d: load lq %0d all from STB1 but missed", cycle, st.uop.lq_id);
      cover_stb1_only++;
      return;
    end
    if (st.stb1_mask != 0) begin
      cover_stb1_mixed++;
      if (!e3_o.hit) cover_stb1_partial_miss++;
    end
    if (e3_o.hit) begin
      cover_hit++;
      if (absent_from.exists(line) && st.e2_cycle >= absent_from[line]) begin
        $fatal(1, "cycle %0d: load hit line %h after its probe", cycle, line);
      end
      return;
    end
    cover_miss++;
    begin
      int m;
      m = find_mshr(line);
      if (m >= 0 && mshr[m].state != M_HANDED) begin
        waiter_t waiter;
        waiter.m   = m;
        waiter.uop = st.uop;
        waiters.push_back(waiter);
      end else if (m < 0 && !remote_pending.exists(line) && free_mshr() >= 0) begin
        waiter_t waiter;
        m = free_mshr();
        open_mshr(m, line, alias_of_va(st.uop.va), 1'b0);
        waiter.m   = m;
        waiter.uop = st.uop;
        waiters.push_back(waiter);
      end else begin
        park(st.uop, 4, 30);
      end
    end
  endtask

  // Sample outputs, check them and update the model
  task automatic sample ();
    int grants;
    csl_uop_t granted;
    stage_t next_e2;
    op_last  = 3'(dut.e2_op_q);
    set_last = dut.e2_set_q;

    if (!rst_ni) begin
      if (slot_allow_o || wb_ready_o || fill_ready_o || probe_ready_o || lq_replay_ready_o ||
          sq_replay_ready_o || reroute_pop_o || e3_o.valid || e4_o.valid || e2_valid_o ||
          fill_done_o || probe_done_o) begin
        $fatal(1, "cycle %0d: port active in reset", cycle);
      end
      allow_last = 1'b0;
      return;
    end

    // STB1 bytes of the load in E3, from the model state at the start of the cycle
    st_e3.stb1_mask = '0;
    st_e3.stb1_data = '0;
    if (st_e3.valid && st_e3.searched) begin
      byte unsigned mask;
      byte unsigned data[GRANULE_BYTES];
      int unsigned sq[GRANULE_BYTES];
      stb1_model.resolve(st_e3.search, 64'(st_e3.pa) >> 3, mask, data, sq);
      st_e3.stb1_mask = mask & st_e3.uop.mask;
      for (int b = 0; b < GRANULE_BYTES; b++) st_e3.stb1_data[b] = data[b];
      if (st_e3.tlb_ok) begin
        if (e3_o.fwd.stb1 !== st_e3.stb1_mask) begin
          $fatal(1, "cycle %0d: load lq %0d STB1 bytes %b, model %b", cycle, st_e3.uop.lq_id,
                 e3_o.fwd.stb1, st_e3.stb1_mask);
        end
        for (int b = 0; b < GRANULE_BYTES; b++) begin
          if (st_e3.stb1_mask[b] && e3_o.fwd.sq_id[b] !== sq_id_t'(sq[b])) begin
            $fatal(1, "cycle %0d: load lq %0d byte %0d from sq %h, model %h", cycle,
                   st_e3.uop.lq_id, b, e3_o.fwd.sq_id[b], sq[b]);
          end
        end
        if (st_e3.stb1_mask != 0) cover_stb1_bytes++;
      end else begin
        st_e3.stb1_mask = '0;
      end
    end else if (st_e3.valid && st_e3.uop.kind == UOP_LOAD && st_e3.tlb_ok && e3_o.fwd.stb1 != 0) begin
      $fatal(1, "cycle %0d: load lq %0d took STB1 bytes without a search", cycle, st_e3.uop.lq_id);
    end

    // Pipeline stages against the expectation
    if (st_e2.valid && st_e2.uop.kind != UOP_RETURN) begin
      if (!e2_valid_o || e2_uop_o !== st_e2.uop) begin
        $fatal(1, "cycle %0d: E2 missing lq %0d sq %0d", cycle, st_e2.uop.lq_id, st_e2.uop.sq_id);
      end
    end else if (e2_valid_o) begin
      $fatal(1, "cycle %0d: unexpected E2 µop", cycle);
    end
    if (e3_o.valid !== st_e3.valid || (st_e3.valid && e3_o.uop !== st_e3.uop)) begin
      $fatal(1, "cycle %0d: E3 valid %0d expected %0d", cycle, e3_o.valid, st_e3.valid);
    end
    if (st_e3.valid && st_e3.uop.kind == UOP_LOAD) begin
      load_in_e3(st_e3);
    end

    // Mark a translated store executed, and replay one without a translation from STB2
    if (st_e3.valid && st_e3.uop.kind == UOP_STORE && !killed(st_e3.uop)) begin
      int index;
      index = stb2_index(st_e3.uop.sq_id);
      if (index < 0)
        $fatal(1, "cycle %0d: store sq %h in E3 holds no STB2 entry", cycle, st_e3.uop.sq_id);
      if (st_e3.tlb_ok) begin
        stb2_q[index].executed = 1'b1;
        stb2_q[index].ready_cycle = cycle + 4;
      end else begin
        sq_q.push_back(st_e3.uop);
      end
    end
    if (e4_o.valid !== st_e4.valid || (st_e4.valid && e4_o.uop !== st_e4.uop)) begin
      $fatal(1, "cycle %0d: E4 valid %0d expected %0d", cycle, e4_o.valid, st_e4.valid);
    end
    if (st_e4.valid) begin
      if (st_e4.uop.kind == UOP_RETURN) begin
        cover_return++;
        if (e4_o.data !== st_e4.uop.data) $fatal(1, "cycle %0d: return data changed", cycle);
      end else if (st_e4.uop.kind == UOP_LOAD && st_e4.tlb_ok && st_e4.hit) begin
        int key;
        check_load(st_e4, e4_o.data, e4_o.raw);
        key = int'(st_e4.uop.lq_id);
        if (results.exists(key)) begin
          results[key].done = 1'b1;
          results[key].data = e4_o.data;
          results[key].data_cycle = cycle;
        end
      end
    end

    // Grants of this cycle
    grants  = 0;
    granted = '0;
    if (e1_valid_i) begin
      grants++;
      granted = issue_q.pop_front();
      if (granted.kind == UOP_LOAD && results.exists(int'(granted.lq_id))) begin
        results[int'(granted.lq_id)].e1_cycle = cycle;
      end
    end
    if (reroute_pop_o) begin
      if (!reroute_valid_i) $fatal(1, "cycle %0d: reroute popped while empty", cycle);
      grants++;
      granted = reroute_q.pop_front();
      if (cycle - reroute_since > longint'(reroute_wait_max)) begin
        reroute_wait_max = int'(cycle - reroute_since);
      end
      reroute_since = cycle + 1;
    end
    if (lq_replay_ready_o) begin
      if (!lq_replay_valid_i) $fatal(1, "cycle %0d: LQ replay ready while idle", cycle);
      grants++;
      granted = lq_q.pop_front();
      void'(lq_wake_q.pop_front());
    end
    if (sq_replay_ready_o) begin
      if (!sq_replay_valid_i) $fatal(1, "cycle %0d: STB2 replay ready while idle", cycle);
      grants++;
      granted = sq_q.pop_front();
    end
    if (grants > 1) $fatal(1, "cycle %0d: %0d µops granted in one slot", cycle, grants);
    if (!reroute_valid_i) reroute_since = cycle + 1;

    // Fill and probe handshakes
    if (fill_ready_o) begin
      int m;
      if (!fill_valid_i) $fatal(1, "cycle %0d: fill ready without a fill", cycle);
      m = fill_order.pop_front();
      mshr[m].state = M_HANDED;
      if (mshr[m].error) begin
        cover_fill_error++;
      end else begin
        model.l1_alias[mshr[m].line] = mshr[m].alias_bits;
        absent_from.delete(mshr[m].line);
      end
      cover_fill++;
    end
    if (fill_done_o) begin
      int found;
      int place;
      found = -1;
      for (int m = 0; m < Mshrs; m++) if (mshr[m].state == M_HANDED) found = m;
      if (found < 0) $fatal(1, "cycle %0d: fill done without a fill", cycle);

      // Offer the woken loads ahead of every other replay, behind loads woken earlier, as the LQ
      // picks them. They then reach the arbiter before the probe hold of the fill ends.
      place = 0;
      while (place < lq_wake_q.size() && lq_wake_q[place]) place++;
      for (int w = 0; w < waiters.size(); w++) begin
        if (waiters[w].m == found) begin
          lq_q.insert(place, waiters[w].uop);
          lq_wake_q.insert(place, 1'b1);
          place++;
          waiters.delete(w);
          w--;
        end
      end
      mshr[found].state = M_FREE;
    end
    if (probe_ready_o) begin
      if (!probe_valid_i) $fatal(1, "cycle %0d: probe ready without a probe", cycle);
      probe_flight.push_back(probe_q.pop_front());
    end
    if (probe_done_o) begin
      probe_t probe;
      if (probe_flight.size() == 0) $fatal(1, "cycle %0d: probe done without a probe", cycle);
      probe = probe_flight.pop_front();
      cover_probe++;
      probes_done++;
      if (probe.kind == 1) begin
        mshr[probe.m].state = M_SEND;
      end else if (probe.kind == 2) begin
        absent_from[probe.line] = cycle - 1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if ($urandom_range(3) == 0) begin
            model.write((probe.line << LINE_OFFSET_W) + 64'(b), 8'($urandom()), cycle);
          end
        end
        remote_pending.delete(probe.line);
      end
    end

    // READ sent: snapshot the line the L2 returns
    if (read_sent_valid_i) begin
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr[m].state == M_SENT && line_t'(mshr[m].line) == read_sent_line_i) begin
          mshr[m].data  = model.line_now(mshr[m].line);
          mshr[m].state = M_FILL;
          mshr[m].due   = cycle + longint'($urandom_range(2, fill_delay_max));
        end
      end
    end

    // Committed store accepted
    if (wb_valid_i) begin
      if (wb_ready_o && read_sent_valid_i && wb_i.pa[PA_W-1:LINE_OFFSET_W] == read_sent_line_i) begin
        cover_store_at_send++;
      end
      if (wb_ready_o) begin
        if (stb2_q.size() == 0 || stb2_q[0].sq_id != wb_i.sq_id || !stb2_q[0].committed)
          $fatal(1, "cycle %0d: sq %h left out of program order", cycle, wb_i.sq_id);
        void'(stb2_q.pop_front());
        for (int b = 0; b < GRANULE_BYTES; b++) begin
          if (wb_i.mask[b]) model.write((64'(wb_i.pa) & ~64'h7) + 64'(b), wb_i.data[b], cycle);
        end
        wb_have = 1'b0;
        cover_wb++;
        if (cycle - wb_offered > longint'(wb_stall_max)) wb_stall_max = int'(cycle - wb_offered);
        wb_offered = cycle + 1;
      end
    end else begin
      wb_offered = cycle + 1;
    end

    // Remote write before an armed READ
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_ARMED && mshr[m].remote_write) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if ($urandom_range(1) == 0) begin
            model.write((mshr[m].line << LINE_OFFSET_W) + 64'(b), 8'($urandom()), cycle);
          end
        end
        mshr[m].remote_write = 1'b0;
      end
    end

    // Fills become due
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].state == M_FILL && mshr[m].due <= cycle) begin
        bit queued;
        queued = 1'b0;
        foreach (fill_order[i]) if (fill_order[i] == m) queued = 1'b1;
        if (!queued) fill_order.push_back(m);
      end
    end

    // Present a probe in the write slot of a fill
    if (probe_at_fill && op_last == 3'd2) begin
      probe_q.push_back(fill_probe);
      probe_at_fill = 1'b0;
    end

    // Coverage of the array schedule
    if (op_last == 3'd2 && prev_op == 3'd6 && set_last == prev_set) cover_adjacent++;
    if (op_last == 3'd5 && prev_op == 3'd3 && set_last == prev_set) cover_adjacent++;
    if (dut.e3_op_q == 3'd7 && dut.tag_hit && dut.look_ok) cover_alias_look++;
    if (dut.e2_op_q == 3'd5 && dut.wb_forced) cover_forced++;
    if (dut.e3_op_q == 3'd7 && dut.u_wb.purge_q[dut.e3_idx_q]) cover_purge++;
    prev_op = op_last;
    prev_set = set_last;

    // DTLB answer for the µop now in E2
    tlb_next = '0;
    tlb_next_ok = 1'b0;
    tlb_next_pa = 0;
    if (e2_valid_o) begin
      tlb_next.pa = PA_W'(translate(e2_uop_o.va));
      if (inject && $urandom_range(99) < 2) begin
        tlb_next.miss = 1'b1;
      end else begin
        tlb_next.hit = 1'b1;
        tlb_next_ok  = 1'b1;
      end
      tlb_next_pa = longint'(tlb_next.pa);
    end

    // STB1 model: search for the load in E2, then this cycle's updates
    begin
      inputs_t in;
      in = '{default: 0};
      if (st_e2.valid && st_e2.uop.kind == UOP_LOAD && !st_e2.uop.skip_stb1) begin
        st_e2.searched = 1'b1;
        st_e2.search   = stb1_model.search(st_e2.uop.va >> 3);
      end
      if (st_e2.valid && st_e2.uop.kind == UOP_LOAD && st_e2.uop.skip_stb1) cover_skip++;
      if (st_e2.valid && st_e2.uop.kind == UOP_STORE && st_e2.uop.nfs) cover_nfs++;
      if (st_e2.valid && st_e2.uop.kind == UOP_STORE && !st_e2.uop.nfs && !killed(st_e2.uop)) begin
        in.alloc = 1'b1;
        in.alloc_va = st_e2.uop.va >> 3;
        in.alloc_mask = st_e2.uop.mask;
        in.alloc_sq = st_e2.uop.sq_id;
        for (int b = 0; b < GRANULE_BYTES; b++) in.alloc_data[b] = st_e2.uop.data[b];
      end
      if (stb1_model.last_valid) begin
        in.translate_ok = st_e3.tlb_ok;
        in.translate_pa = 64'(st_e3.pa) >> 3;
      end
      in.leave = wb_valid_i && wb_ready_o;
      in.leave_sq = wb_i.sq_id;
      in.flush = flush_now;
      in.flush_sq = flush_cur.sq_id;
      in.purge = stb1_purge_now;
      if (in.leave) cover_stb1_leave++;
      stb1_model.step(in);
      stb1_purge_now = 1'b0;
    end

    // Advance the expected pipeline
    next_e2 = '{default: 0};
    if (grants == 1 && !killed(granted)) begin
      next_e2.valid = 1'b1;
      next_e2.uop = granted;
      next_e2.e2_cycle = cycle + 1;
    end
    if (st_e3.valid && !killed(st_e3.uop)) st_e4 = st_e3;
    else st_e4 = '{default: 0};
    if (st_e2.valid && !killed(st_e2.uop)) begin
      st_e3 = st_e2;
      st_e3.tlb_ok = tlb_next_ok;
      st_e3.pa = tlb_next_pa;
    end else begin
      st_e3 = '{default: 0};
    end
    st_e2 = next_e2;

    // Flush the sources as the other units would
    if (flush_now) begin
      cover_flush++;
      for (int i = 0; i < issue_q.size(); i++)
      if (killed(issue_q[i])) begin
        issue_q.delete(i);
        i--;
      end
      for (int i = 0; i < reroute_q.size(); i++)
      if (killed(reroute_q[i])) begin
        reroute_q.delete(i);
        i--;
      end
      for (int i = 0; i < sq_q.size(); i++)
      if (killed(sq_q[i])) begin
        sq_q.delete(i);
        i--;
      end
      for (int i = 0; i < lq_q.size(); i++) begin
        if (killed(lq_q[i])) begin
          lq_q.delete(i);
          lq_wake_q.delete(i);
          i--;
        end
      end
      for (int i = 0; i < walk_q.size(); i++)
      if (killed(walk_q[i].uop)) begin
        walk_q.delete(i);
        i--;
      end
      for (int i = 0; i < waiters.size(); i++)
      if (killed(waiters[i].uop)) begin
        waiters.delete(i);
        i--;
      end
      stb2_flush(flush_cur.sq_id);
      next_lq   = flush_cur.lq_id;
      next_sq   = flush_cur.sq_id;
      flush_now = 1'b0;
    end

    // Parked loads replay when due
    for (int i = 0; i < walk_q.size(); i++) begin
      if (walk_q[i].due <= cycle) begin
        lq_q.push_back(walk_q[i].uop);
        lq_wake_q.push_back(1'b0);
        walk_q.delete(i);
        i--;
      end
    end

    allow_last = slot_allow_o;
  endtask

  // Cycle engine: drive before the edge, then sample
  initial begin
    forever begin
      @(negedge clk_i);
      drive();
      #1;
      sample ();
      cycle++;
    end
  end

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  function automatic bit drained();
    bit busy;
    busy = issue_q.size() > 0 || reroute_q.size() > 0 || lq_q.size() > 0 || sq_q.size() > 0 ||
        walk_q.size() > 0 || waiters.size() > 0 || probe_q.size() > 0 ||
        probe_flight.size() > 0 || wb_have || wb_q.size() > 0 || st_e2.valid || st_e3.valid ||
        st_e4.valid || fill_order.size() > 0;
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
        $fatal(1, "%s: traffic not drained after %0d cycles (issue %0d lq %0d walk %0d wait %0d)",
               what, limit, issue_q.size(), lq_q.size(), walk_q.size(), waiters.size());
      end
    end
  endtask

  // Issue one load and wait for its data, replaying through misses
  task automatic do_load(longint unsigned va, mem_size_e size, logic is_unsigned,
                         output bit first_hit, output logic [XLEN-1:0] data);
    csl_uop_t uop;
    int key;
    int unsigned waited;
    uop = make_load(va, size, is_unsigned);
    key = int'(uop.lq_id);
    results[key] = '{default: 0};
    issue_q.push_back(uop);
    waited = 0;
    while (!results[key].done) begin
      step();
      waited++;
      if (waited > 2000) $fatal(1, "load of %h never completed", va);
    end
    first_hit = results[key].first_hit;
    data = results[key].data;
    results.delete(key);
  endtask

  task automatic commit_store(csl_store_commit_t store);
    commit_through(store);
    while (wb_q.size() > 0 || wb_have) step();
  endtask

  // A store that executed outside this bank's STB1 takes the next SQ id at once
  function automatic csl_store_commit_t store_at(longint unsigned va, logic [7:0] mask,
                                                 logic [63:0] data, bit dispatch = 1'b1);
    csl_store_commit_t store;
    store = '0;
    store.pa = PA_W'(translate(va));
    store.alias_bits = ALIAS_W'(alias_of_va(va));
    store.mask = mask;
    store.data = data;
    if (dispatch) store.sq_id = stb2_alloc(store, 1'b1);
    return store;
  endfunction

  task automatic remote_write(longint unsigned line);
    probe_t probe;
    remote_pending[line] = 1'b1;
    probe.kind = 2;
    probe.m = -1;
    probe.line = line;
    probe.alias_bits = model.l1_alias.exists(line) ? model.l1_alias[line] : 0;
    model.l1_alias.delete(line);
    probe_q.push_back(probe);
  endtask

  // Directed: load alignment and extension for every size and offset
  task automatic test_alignment();
    longint unsigned va;
    bit hit;
    logic [XLEN-1:0] data;
    int unsigned loads;
    $display("test alignment: sizes B H W D at every offset, signed and unsigned");
    va = line_va(0, 0, 0) | 64'h10;
    do_load(va, SIZE_D, 1'b0, hit, data);
    loads = 0;
    for (int pattern = 0; pattern < 2; pattern++) begin
      logic [63:0] bytes;
      bytes = (pattern == 0) ? 64'h18E7_4695_74F3_0281 : 64'h9867_C615_F473_8201;
      commit_store(store_at(va, 8'hFF, bytes));
      for (int size = 0; size < 4; size++) begin
        int unsigned width;
        width = 1 << size;
        for (int offset = 0; offset + width <= GRANULE_BYTES; offset++) begin
          for (int unsigned_load = 0; unsigned_load < 2; unsigned_load++) begin
            do_load(va | 64'(offset), mem_size_e'(size), 1'(unsigned_load), hit, data);
            loads++;
          end
        end
      end
    end
    $display("test alignment: %0d loads checked", loads);
  endtask

  // Directed: probe invalidation
  task automatic test_probe();
    longint unsigned va;
    longint unsigned line;
    bit hit;
    logic [XLEN-1:0] data;
    $display("test probe: hit, probe with remote write, miss, refill");
    va   = line_va(4, 0, 1) | 64'h28;
    line = translate(va) >> LINE_OFFSET_W;
    do_load(va, SIZE_D, 1'b0, hit, data);
    do_load(va, SIZE_D, 1'b0, hit, data);
    if (!hit) $fatal(1, "test probe: line not present after its fill");
    remote_write(line);
    while (remote_pending.exists(line)) step();
    do_load(va, SIZE_D, 1'b0, hit, data);
    if (hit) $fatal(1, "test probe: line still present after the probe");
    do_load(va, SIZE_D, 1'b0, hit, data);
    if (!hit) $fatal(1, "test probe: line not present after the refill");

    // A probe of an absent line changes nothing
    begin
      probe_t probe;
      probe = '{kind: 0, m: -1, line: line ^ 64'h100, alias_bits: 0};
      probe_q.push_back(probe);
      while (probe_q.size() > 0 || probe_flight.size() > 0) step();
    end
    do_load(va, SIZE_D, 1'b0, hit, data);
    if (!hit) $fatal(1, "test probe: probe of another line removed this one");
  endtask

  // Directed: arbitration order with every source waiting
  task automatic test_priority();
    csl_uop_t wake_uop, lq_uop, reroute_uop, sq_uop;
    longint granted[string];
    longint start;
    int m;
    $display("test priority: fill, wake, probe, reroute, LQ replay, STB2 replay at once");
    wait_drained(500, "test priority");
    hold_sources = 1'b1;
    wake_uop = make_load(line_va(1, 0, 0), SIZE_D, 1'b0);
    reroute_uop = make_load(line_va(1, 0, 1), SIZE_D, 1'b0);
    lq_uop = make_load(line_va(2, 0, 0), SIZE_D, 1'b0);
    sq_uop = make_store(line_va(2, 0, 1));
    lq_q.push_back(wake_uop);
    lq_wake_q.push_back(1'b1);
    lq_q.push_back(lq_uop);
    lq_wake_q.push_back(1'b0);
    reroute_q.push_back(reroute_uop);
    sq_q.push_back(sq_uop);
    probe_q.push_back('{kind: 0, m: -1, line: translate(line_va(3, 0, 5)) >> 6, alias_bits: 0});
    m = free_mshr();
    mshr[m].line = translate(line_va(5, 0, 5)) >> LINE_OFFSET_W;
    mshr[m].alias_bits = 0;
    mshr[m].data = model.line_now(mshr[m].line);
    mshr[m].state = M_FILL;
    fill_order.push_back(m);
    step();
    hold_sources = 1'b0;
    start = cycle;
    while (granted.size() < 6) begin
      @(negedge clk_i);
      #2;
      if (lq_replay_ready_o && lq_replay_wake_i) granted["wake"] = cycle - 1;
      if (lq_replay_ready_o && !lq_replay_wake_i) granted["lq"] = cycle - 1;
      if (fill_ready_o) granted["fill"] = cycle - 1;
      if (probe_ready_o) granted["probe"] = cycle - 1;
      if (reroute_pop_o) granted["reroute"] = cycle - 1;
      if (sq_replay_ready_o) granted["sq"] = cycle - 1;
      if (cycle - start > 50) begin
        foreach (granted[name])
        $display("  %-8s granted in cycle %0d", name, granted[name] - start);
        $fatal(1, "test priority: sources not served");
      end
    end
    foreach (granted[name]) $display("  %-8s granted in cycle %0d", name, granted[name] - start);
    // The fill reserves its pair one cycle ahead, so the wake takes the first slot. Fill ready
    // comes with the write, two cycles after the read won its slot. By the fourth slot both
    // replays have waited two cycles, so they rank above the reroute and take turns.
    if (!(granted["wake"] - start == 0 && granted["fill"] - start == 3 &&
          granted["probe"] - start == 3 && granted["lq"] - start == 4 &&
          granted["sq"] - start == 5 && granted["reroute"] - start == 6)) begin
      $fatal(1, "test priority: order differs from fill, wake, probe, aged LQ, aged STB2, reroute");
    end
    wait_drained(500, "test priority");
  endtask

  // Directed: coalescing, forced updates and the reroute yield
  task automatic test_write_buffer();
    int unsigned reroutes;
    $display("test write buffer: coalescing under full issue, forced updates, reroute yield");
    wait_drained(500, "test write buffer");
    issue_stream = 1'b1;
    for (int i = 0; i < 400; i++) issue_q.push_back(make_load(line_va(0, 0, 0), SIZE_D, 1'b0));
    step(4);

    // Stores to two lines coalesce and never stall
    wb_stall_max = 0;
    for (int i = 0; i < 24; i++) begin
      commit_through(store_at(
                     line_va(
                         i % 2, 0, 1
                     ) | 64'((i % 8) << 3),
                     8'($urandom_range(
                         1, 255
                     )),
                     {
                       $urandom(), $urandom()
                     }
                     ));
    end
    while (wb_q.size() > 0 || wb_have) step();
    if (wb_stall_max != 0)
      $fatal(1, "test write buffer: coalescing stores stalled %0d cycles", wb_stall_max);

    // Stores to many lines force updates while issue runs
    for (int i = 0; i < 40; i++) begin
      commit_through(store_at(
                     line_va(
                         i % 4, 0, (i / 4) % 3 == 2 ? 5 : (i / 4) % 3
                     ) | 64'(((i / 12) % 2) << 7) | 64'((i % 8) << 3),
                     8'hFF,
                     {
                       $urandom(), $urandom()
                     }
                     ));
    end
    reroute_wait_max = 0;
    reroutes = 0;
    while (wb_q.size() > 0 || wb_have) begin
      if (reroute_q.size() == 0 && $urandom_range(3) == 0) begin
        reroute_q.push_back(make_load(line_va(1, 0, 0), SIZE_D, 1'b0));
        reroutes++;
      end
      step();
    end
    $display("test write buffer: %0d reroutes, longest wait %0d cycles, forced reads %0d",
             reroutes, reroute_wait_max, cover_forced);
    if (cover_forced == 0) $fatal(1, "test write buffer: no forced update seen");
    // Two slots may already be promised to issue, then one forced pair runs before the yield
    if (reroute_wait_max > 4)
      $fatal(1, "test write buffer: reroute waited %0d cycles", reroute_wait_max);
    issue_q.delete();
    issue_stream = 1'b0;
    wait_drained(2000, "test write buffer");
  endtask

  // Directed: write-buffer update and fill to one set in adjacent slots
  task automatic test_adjacent();
    bit hit;
    logic [XLEN-1:0] data;
    $display("test adjacent: write-buffer update beside a fill of the same set");
    for (int round = 0; round < 24; round++) begin
      int m;
      int page;
      for (int p = 0; p < 4; p++) do_load(line_va(p, 0, 5), SIZE_D, 1'b0, hit, data);
      page = round % 4;
      commit_through(store_at(
                     line_va(page, 0, 5) | 64'((round % 8) << 3), 8'hFF, {$urandom(), $urandom()}));
      step(round % 6);
      m = free_mshr();
      mshr[m].line = translate(line_va(4 + round % 2, 0, 5)) >> LINE_OFFSET_W;
      mshr[m].alias_bits = 0;
      mshr[m].data = model.line_now(mshr[m].line);
      mshr[m].state = M_FILL;
      fill_order.push_back(m);
      model.l1_alias[mshr[m].line] = 0;
      wait_drained(500, "test adjacent");
      for (int p = 0; p < 6; p++)
      do_load(line_va(p, 0, 5) | 64'((round % 8) << 3), SIZE_D, 1'b0, hit, data);
    end
    $display("test adjacent: %0d adjacent update and fill pairs", cover_adjacent);
    if (cover_adjacent == 0) $fatal(1, "test adjacent: case not reached");
  endtask

  // Directed: entries dropped at READ sent, later stores held for the fill
  task automatic test_read_sent();
    longint unsigned va;
    longint unsigned line;
    bit hit;
    logic [XLEN-1:0] data;
    int m;
    $display("test read sent: drop at READ, remote write before it, hold later stores");
    for (int round = 0; round < 8; round++) begin
      va   = line_va(1 + round % 3, 0, 1) | 64'h20;
      line = translate(va) >> LINE_OFFSET_W;
      remote_write(line);
      while (remote_pending.exists(line)) step();
      commit_store(store_at(va, 8'h0F, {$urandom(), $urandom()}));
      m = free_mshr();
      mshr[m].line = line;
      mshr[m].alias_bits = 0;
      mshr[m].remote_write = 1'b1;
      mshr[m].due = cycle;
      mshr[m].store_at_send = round % 2 == 0;
      mshr[m].store = store_at(va, 8'hC0, {$urandom(), $urandom()}, round % 2 == 0);
      mshr[m].state = M_SEND;
      while (mshr[m].state == M_SEND || mshr[m].state == M_ARMED) step();
      if (round % 2 == 1) commit_store(store_at(va, 8'h30, {$urandom(), $urandom()}));
      do_load(va, SIZE_D, 1'b0, hit, data);
      wait_drained(500, "test read sent");
      do_load(va, SIZE_D, 1'b0, hit, data);
      if (!hit) $fatal(1, "test read sent: line missing after its fill");
    end
    $display("test read sent: %0d stores accepted in the cycle of their READ", cover_store_at_send);
    if (cover_store_at_send == 0) $fatal(1, "test read sent: no store met its READ");
  endtask

  // Directed: store through another alias of a cached line
  task automatic test_alias();
    bit hit;
    logic [XLEN-1:0] data;
    int unsigned looks_before;
    $display("test alias: store through one alias, loads through the others");
    looks_before = cover_alias_look;
    for (int round = 0; round < 12; round++) begin
      int unsigned first, second;
      longint unsigned offset;
      first  = round % 4;
      second = (round + 1 + round / 4) % 4;
      offset = 64'((round % 8) << 3);
      do_load(line_va(2, first, 0) | offset, SIZE_D, 1'b0, hit, data);
      commit_store(
          store_at(
          line_va(2, second, 0) | offset, 8'($urandom_range(1, 255)), {$urandom(), $urandom()}));
      step(40);
      do_load(line_va(2, first, 0) | offset, SIZE_D, 1'b0, hit, data);
      do_load(line_va(2, second, 0) | offset, SIZE_D, 1'b0, hit, data);
      do_load(line_va(2, first, 0) | offset, SIZE_D, 1'b0, hit, data);
    end
    $display("test alias: %0d copies found in another alias set", cover_alias_look - looks_before);
    if (cover_alias_look == looks_before)
      $fatal(1, "test alias: no copy found under another alias");
  endtask

  // Directed: a READ through one alias while another alias holds the line and a store to it
  // waits in the write buffer, with the L2 probing the old alias only before the fill
  task automatic test_alias_read();
    bit hit;
    logic [XLEN-1:0] data;
    longint unsigned busy_va;
    int unsigned purges_before;
    $display("test alias read: READ drops a store while another alias holds the line");
    purges_before = cover_purge;
    busy_va = line_va(0, 0, 0);
    do_load(busy_va, SIZE_D, 1'b0, hit, data);
    for (int round = 0; round < 8; round++) begin
      int unsigned cached, other, probes_before, waited;
      longint unsigned offset, cached_va, other_va, line;
      csl_uop_t uop;
      int key, m;
      cached = round % 4;
      other = (cached + 1 + round / 4) % 4;
      offset = 64'((round % 8) << 3);
      cached_va = line_va(3, cached, 2) | offset;
      other_va = line_va(3, other, 2) | offset;
      line = translate(cached_va) >> LINE_OFFSET_W;
      do_load(cached_va, SIZE_D, 1'b0, hit, data);
      do_load(cached_va, SIZE_D, 1'b0, hit, data);
      if (!hit) $fatal(1, "test alias read: line not cached under alias %0d", cached);

      // Keep the slots busy so that the store stays in the write buffer
      issue_stream = 1'b1;
      for (int i = 0; i < 40; i++) issue_q.push_back(make_load(busy_va, SIZE_D, 1'b0));
      step(3);
      commit_store(store_at(other_va, 8'hFF, {$urandom(), $urandom()}));

      // Send the READ through the other alias and hold its fill
      m = free_mshr();
      mshr[m].line = line;
      mshr[m].alias_bits = other;
      mshr[m].remote_write = 1'b0;
      mshr[m].store_at_send = 1'b0;
      mshr[m].error = 1'b0;
      mshr[m].due = cycle;
      mshr[m].state = M_SEND;
      while (mshr[m].state == M_SEND || mshr[m].state == M_ARMED) step();
      mshr[m].due = Never;
      issue_q.delete();
      issue_stream = 1'b0;

      // Load through the cached alias before the probe of that alias
      uop = make_load(cached_va, SIZE_D, 1'b0);
      key = int'(uop.lq_id);
      results[key] = '{default: 0};
      issue_q.push_back(uop);
      step(8);
      probes_before = probes_done;
      probe_q.push_back('{kind: 0, m: -1, line: line, alias_bits: cached});
      while (probes_done == probes_before) step();
      mshr[m].due = cycle;
      waited = 0;
      while (!results[key].done) begin
        step();
        waited++;
        if (waited > 2000) $fatal(1, "test alias read: load never completed");
      end
      results.delete(key);
      wait_drained(2000, "test alias read");
    end
    $display("test alias read: %0d purge lookups", cover_purge - purges_before);
    if (cover_purge == purges_before) $fatal(1, "test alias read: no purge lookup made");
  endtask

  // Directed: a remote write invalidates a line while a store to it waits in the write buffer
  task automatic test_probe_over_store();
    bit hit;
    logic [XLEN-1:0] data;
    longint unsigned busy_va;
    $display("test probe over store: remote write while the store waits for a slot");
    busy_va = line_va(0, 0, 0);
    do_load(busy_va, SIZE_D, 1'b0, hit, data);
    for (int round = 0; round < 4; round++) begin
      longint unsigned va, line;
      csl_uop_t uop;
      int key;
      int unsigned waited;
      va   = line_va(1, 0, 5) | 64'(round << 3);
      line = translate(va) >> LINE_OFFSET_W;
      do_load(va, SIZE_D, 1'b0, hit, data);
      do_load(va, SIZE_D, 1'b0, hit, data);
      if (!hit) $fatal(1, "test probe over store: line not cached");

      // Keep the slots busy so that the store stays in the write buffer
      issue_stream = 1'b1;
      for (int i = 0; i < 60; i++) issue_q.push_back(make_load(busy_va, SIZE_D, 1'b0));
      step(3);
      commit_store(store_at(va, 8'hFF, {$urandom(), $urandom()}));
      remote_write(line);
      while (remote_pending.exists(line)) step();

      // The load must miss and read the remote bytes, not the store's
      uop = make_load(va, SIZE_D, 1'b0);
      key = int'(uop.lq_id);
      results[key] = '{default: 0};
      issue_q.push_front(uop);
      waited = 0;
      while (!results[key].done) begin
        step();
        waited++;
        if (waited > 2000) $fatal(1, "test probe over store: load never completed");
      end
      if (results[key].first_hit) $fatal(1, "test probe over store: load hit after the probe");
      results.delete(key);
      issue_q.delete();
      issue_stream = 1'b0;
      wait_drained(2000, "test probe over store");
    end
    $display("test probe over store: 4 loads missed after the probe");
  endtask

  // Directed: a fill with the error flag installs nothing and releases the stores held for it
  task automatic test_fill_error();
    bit hit;
    logic [XLEN-1:0] data;
    $display("test fill error: stores held for a fill with the error flag");
    for (int round = 0; round < 4; round++) begin
      longint unsigned va, line;
      int m;
      va   = line_va(5, round, 5) | 64'h18;
      line = translate(va) >> LINE_OFFSET_W;
      remote_write(line);
      while (remote_pending.exists(line)) step();
      commit_store(store_at(va, 8'h0F, {$urandom(), $urandom()}));
      m = free_mshr();
      mshr[m].line = line;
      mshr[m].alias_bits = round;
      mshr[m].remote_write = 1'b0;
      mshr[m].due = cycle;
      mshr[m].store_at_send = 1'b1;
      mshr[m].store = store_at(va, 8'hC0, {$urandom(), $urandom()});
      mshr[m].error = 1'b1;
      mshr[m].state = M_SEND;
      while (mshr[m].state == M_SEND || mshr[m].state == M_ARMED) step();
      for (int b = 0; b < LINE_BYTES; b++) mshr[m].data[b] = 8'($urandom());
      commit_store(store_at(va, 8'h30, {$urandom(), $urandom()}));
      while (mshr[m].state != M_FREE) step();
      step(60);
      if (dut.u_wb.valid_q != '0) begin
        $fatal(1, "test fill error: write buffer entries %b still held after the fill",
               dut.u_wb.valid_q);
      end
      do_load(va, SIZE_D, 1'b0, hit, data);
      if (hit) $fatal(1, "test fill error: the fill with the error flag was installed");
      wait_drained(500, "test fill error");
    end
    $display("test fill error: %0d fills with the error flag", cover_fill_error);
    if (cover_fill_error == 0) $fatal(1, "test fill error: no fill with the error flag");
  endtask

  // Directed: a probe to a line arrives in the write slot of its fill, with a load waiting
  task automatic test_fill_probe();
    $display("test fill probe: probe to the line in the write slot of its fill");
    for (int round = 0; round < 8; round++) begin
      longint unsigned va, line;
      csl_uop_t uop;
      int key, m, probes_before;
      int unsigned waited;
      va   = line_va(4, round % 4, 1) | 64'((round % 8) << 3);
      line = translate(va) >> LINE_OFFSET_W;
      remote_write(line);
      while (remote_pending.exists(line)) step();
      uop = make_load(va, SIZE_D, 1'b0);
      key = int'(uop.lq_id);
      results[key] = '{default: 0};
      issue_q.push_back(uop);
      waited = 0;
      do begin
        step();
        waited++;
        if (waited > 500) $fatal(1, "test fill probe: load never missed");
        m = find_mshr(line);
      end while (m < 0 || mshr[m].state != M_FILL);
      fill_probe = '{kind: 0, m: -1, line: line, alias_bits: round % 4};
      probe_at_fill = 1'b1;
      probes_before = probes_done;
      waited = 0;
      while (!results[key].done || probes_done == probes_before) begin
        step();
        waited++;
        if (waited > 500) $fatal(1, "test fill probe: load or probe never completed");
      end
      if (results[key].accesses != 2) begin
        $fatal(1, "test fill probe: the woken load took %0d accesses, the probe went first",
               results[key].accesses);
      end
      results.delete(key);
      wait_drained(500, "test fill probe");
    end
    $display("test fill probe: 8 woken loads read their line ahead of the probe");
  endtask

  // Issue stores and then a load back-to-back, and return the load's result
  task automatic store_then_load(csl_uop_t stores[$], csl_uop_t load, output result_t result);
    int key;
    int unsigned waited;
    wait_drained(500, "test stb1");
    key = int'(load.lq_id);
    results[key] = '{default: 0};
    issue_stream = 1'b1;
    foreach (stores[i]) issue_q.push_back(stores[i]);
    issue_q.push_back(load);
    waited = 0;
    while (!results[key].done) begin
      step();
      if (++waited > 2000) $fatal(1, "test stb1: load of %h never completed", load.va);
    end
    issue_stream = 1'b0;
    result = results[key];
    results.delete(key);
  endtask

  // Directed: forwarding from STB1, its hit rule, skip_stb1, nfs and purge
  task automatic test_stb1();
    longint unsigned va;
    bit hit;
    logic [XLEN-1:0] data;
    result_t result;
    csl_uop_t first, second, load;
    logic [GRANULE_BYTES-1:0][7:0] expected;
    $display(
        "test stb1: two stores and cache bytes in cycle 4, absent lines, skip_stb1, nfs, purge");

    // Two stores and cache bytes, the second store issued right before the load
    va = line_va(3, 0, 1) | 64'h18;
    do_load(va, SIZE_D, 1'b0, hit, data);
    first  = make_store(va, 8'h03);
    second = make_store(va, 8'h0C);
    load   = make_load(va, SIZE_D, 1'b1);
    store_then_load('{first, second}, load, result);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      expected[b] = (b < 2) ?
          first.data[b] : (b < 4) ? second.data[b] : model.current(translate(va) + 64'(b));
    end
    if (!result.first_hit || result.data !== expected) begin
      $fatal(1, "test stb1: two stores and cache read %h hit %0d, expected %h", result.data,
             result.first_hit, expected);
    end
    if (result.data_cycle - result.e1_cycle != 3) begin
      $fatal(1, "test stb1: load data %0d cycles after issue, expected 4",
             result.data_cycle - result.e1_cycle + 1);
    end
    $display("test stb1: load from two stores and cache returned in cycle %0d after issue",
             result.data_cycle - result.e1_cycle + 1);

    // Every byte from STB1 hits on a line that is not cached
    va = line_va(7, 0, 2) | 64'h08;
    first = make_store(va, 8'hFF);
    load = make_load(va | 64'h4, SIZE_W, 1'b0);
    store_then_load('{first}, load, result);
    if (!result.first_hit || result.data !== csl_dbank_ref::load_value(first.data, SIZE_W, 1'b0, 4))
      $fatal(
          1,
          "test stb1: load of an absent line fully in STB1 read %h hit %0d",
          result.data,
          result.first_hit
      );

    // Some bytes from STB1 on a line that is not cached: miss, then fill and STB1
    va = line_va(7, 0, 3) | 64'h10;
    first = make_store(va, 8'h0F);
    load = make_load(va, SIZE_D, 1'b1);
    store_then_load('{first}, load, result);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      expected[b] = (b < 4) ? first.data[b] : model.current(translate(va) + 64'(b));
    end
    if (result.first_hit || result.data !== expected)
      $fatal(
          1,
          "test stb1: partial STB1 load on an absent line read %h hit %0d, expected %h miss",
          result.data,
          result.first_hit,
          expected
      );

    // Write-buffer bytes alone do not make a hit on an absent line
    va = line_va(8, 0, 4) | 64'h20;
    commit_store(store_at(va, 8'hFF, {$urandom(), $urandom()}));
    do_load(va, SIZE_D, 1'b0, hit, data);
    if (hit) $fatal(1, "test stb1: write-buffer bytes made a hit on an absent line");

    // A load with skip_stb1 and a store with nfs never meet in STB1
    va = line_va(3, 0, 0) | 64'h30;
    do_load(va, SIZE_D, 1'b0, hit, data);
    first = make_store(va, 8'hFF);
    load  = make_load(va, SIZE_D, 1'b0, 1'b1);
    store_then_load('{first}, load, result);
    if (result.data !== data) $fatal(1, "test stb1: skip_stb1 load read STB1 data");
    first = make_store(va | 64'h8, 8'hFF, 1'b1);
    do_load(va | 64'h8, SIZE_D, 1'b0, hit, data);
    load = make_load(va | 64'h8, SIZE_D, 1'b0);
    store_then_load('{first}, load, result);
    if (result.data !== data) $fatal(1, "test stb1: load read an nfs store from STB1");

    // Purge of the whole STB1
    first = make_store(va | 64'h8, 8'hFF);
    issue_q.push_back(first);
    wait_drained(500, "test stb1");
    stb1_purge_now = 1'b1;
    step();
    do_load(va | 64'h8, SIZE_D, 1'b0, hit, data);
    if (data === first.data) $fatal(1, "test stb1: load read a purged entry");
  endtask

  // Write out every store that STB2 holds
  task automatic retire_stores();
    if (stb2_q.size() > 0) commit_through(stb2_q[stb2_q.size()-1].out);
    while (wb_q.size() > 0 || wb_have) step();
  endtask

  // Directed: flush of a full STB2 at its tail, which keeps the head, and at its head
  task automatic test_stb2_full_flush();
    longint unsigned va;
    bit hit;
    logic [XLEN-1:0] data;
    result_t result;
    csl_uop_t head, load;
    csl_uop_t none [$];
    sq_id_t   tail;
    $display("test stb2 full flush: flush at the tail and at the head of a full STB2");
    for (int round = 0; round < 2; round++) begin
      va = line_va(3, 0, 2) | 64'(8 * (round + 1));
      wait_drained(500, "test stb2 full flush");
      retire_stores();
      do_load(va, SIZE_D, 1'b0, hit, data);

      // Execute the head store into STB1, then dispatch stores until STB2 is full
      head = make_store(va, 8'hFF);
      issue_q.push_back(head);
      wait_drained(500, "test stb2 full flush");
      while (!stb2_full()) void'(make_store(line_va(3, 0, 3), 8'hFF));
      tail = next_sq;
      if (tail[SQ_IDX_W-1:0] != head.sq_id[SQ_IDX_W-1:0] || tail[SQ_ID_W-1] == head.sq_id[SQ_ID_W-1])
        $fatal(
            1,
            "test stb2 full flush: tail %h is not the head %h with the other wrap bit",
            tail,
            head.sq_id
        );

      // Flush at the tail keeps every store, or at the head removes every store
      flush_cur.lq_id = next_lq;
      flush_cur.sq_id = (round == 0) ? tail : head.sq_id;
      flush_now = 1'b1;
      step(2);
      if (stb2_q.size() != ((round == 0) ? Cfg.stb2_entries : 0))
        $fatal(1, "test stb2 full flush: %0d stores left after the flush", stb2_q.size());

      // The load forwards from the head's entry only while the head is kept
      load = make_load(va, SIZE_D, 1'b0);
      store_then_load(none, load, result);
      if (round == 0 && (!result.first_hit || result.data !== head.data))
        $fatal(
            1,
            "test stb2 full flush: load read %h hit %0d after a flush at the tail, head %h",
            result.data,
            result.first_hit,
            head.data
        );
      if (round == 1 && result.data !== data)
        $fatal(
            1,
            "test stb2 full flush: load read %h after a flush at the head, memory %h",
            result.data,
            data
        );
      $display("test stb2 full flush: flush at the %s, load read %h",
               (round == 0) ? "tail" : "head", result.data);

      // Flush the stores behind the head, then write the head out
      if (round == 0) begin
        flush_cur.lq_id = next_lq;
        flush_cur.sq_id = sq_inc(head.sq_id, Cfg.stb2_entries);
        flush_now = 1'b1;
        step(2);
        retire_stores();
        do_load(va, SIZE_D, 1'b0, hit, data);
        if (data !== head.data)
          $fatal(
              1,
              "test stb2 full flush: load read %h after the head left, expected %h",
              data,
              head.data
          );
      end
    end
  endtask

  // Random traffic from every source
  task automatic test_random(int unsigned cycles, bit with_reset);
    $display("test random: %0d cycles", cycles);
    inject = 1'b1;
    for (int unsigned t = 0; t < cycles; t++) begin
      if (issue_q.size() < 4 && $urandom_range(99) < 60) begin
        if ($urandom_range(99) < 80 || stb2_full()) issue_q.push_back(random_load(0, Pages));
        else issue_q.push_back(random_store_uop());
      end
      if (reroute_q.size() < 3 && $urandom_range(99) < 8)
        reroute_q.push_back(random_load(0, Pages));
      if (sq_q.size() < 2 && $urandom_range(99) < 3 && !stb2_full())
        sq_q.push_back(make_store(line_va(1, 1, 1)));
      if (lq_q.size() < 4 && $urandom_range(99) < 2) begin
        lq_q.push_back(make_return());
        lq_wake_q.push_back(1'b0);
      end
      // Dispatch stores that execute in another bank, and commit slowly and quickly in turns so
      // that STB2 and STB1 fill up and drain
      if ($urandom_range(99) < 20 && !stb2_full())
        void'(random_store($urandom_range(LocalPages - 1)));
      if (wb_q.size() < 2 && $urandom_range(99) < (((t / 2000) % 2 == 0) ? 60 : 8)) commit_oldest();
      if ($urandom_range(999) < 4) begin
        longint unsigned line;
        line = translate(line_va(4 + $urandom_range(1), 0, random_index())) >> LINE_OFFSET_W;
        if (find_mshr(line) < 0 && !remote_pending.exists(line)) remote_write(line);
      end
      if ($urandom_range(999) < 3) begin
        probe_q.push_back('{kind: 0, m: -1, alias_bits: random_alias(),
                          line:
                          translate
                          (
                              line_va($urandom_range(LocalPages - 1), 0, random_index())
                          ) >>
                          LINE_OFFSET_W
                          });
      end
      if ($urandom_range(999) < 1) stb1_purge_now = 1'b1;
      if ($urandom_range(999) < 3 && !flush_now) begin
        // Roll back to a recent load boundary
        flush_cur.lq_id = next_lq;
        flush_cur.sq_id = next_sq;
        // Step back only over uncommitted stores, as a flush never removes a committed one
        for (int k = 0; k < int'($urandom_range(2)); k++) begin
          if (k >= stb2_q.size() || stb2_q[stb2_q.size()-1-k].committed) break;
          flush_cur.sq_id = stb2_q[stb2_q.size()-1-k].sq_id;
        end
        for (int k = 0; k < int'($urandom_range(3)); k++) begin
          flush_cur.lq_id = (flush_cur.lq_id[LQ_IDX_W-1:0] == 0) ?
              {~flush_cur.lq_id[LQ_ID_W-1], LQ_IDX_W'(Cfg.lq_entries - 1)} : flush_cur.lq_id - 1;
        end
        flush_now = 1'b1;
        if (stb2_full() && flush_cur.sq_id == next_sq) cover_stb2_full++;
      end
      if (with_reset && t == cycles / 2) begin
        reset_midway();
      end
      if (t % 10000 == 0) begin
        $display("  cycle %0d: hits %0d misses %0d fills %0d probes %0d stores %0d flushes %0d",
                 cycle, cover_hit, cover_miss, cover_fill, cover_probe, cover_wb, cover_flush);
      end
      step();
    end
    wait_drained(5000, "test random");
  endtask

  task automatic clear_state();
    issue_q.delete();
    reroute_q.delete();
    lq_q.delete();
    lq_wake_q.delete();
    sq_q.delete();
    walk_q.delete();
    waiters.delete();
    fill_order.delete();
    probe_q.delete();
    probe_flight.delete();
    probe_at_fill = 1'b0;
    wb_q.delete();
    wb_have = 1'b0;
    remote_pending.delete();
    absent_from.delete();
    model.l1_alias.delete();
    results.delete();
    st_e2 = '{default: 0};
    st_e3 = '{default: 0};
    st_e4 = '{default: 0};
    tlb_next = '0;
    flush_now = 1'b0;
    for (int m = 0; m < Mshrs; m++) mshr[m].state = M_FREE;
    if (stb1_model != null) stb1_model.reset();
    stb1_purge_now = 1'b0;
    stb2_q.delete();
  endtask

  // Reset in mid-traffic, then traffic in the first cycle after it
  task automatic reset_midway();
    $display("  reset in mid-traffic at cycle %0d", cycle);
    @(negedge clk_i);
    rst_ni = 1'b0;
    clear_state();
    step(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    commit_through(random_store(0));
    lq_q.push_back(make_load(line_va(0, 0, 0), SIZE_D, 1'b0));
    lq_wake_q.push_back(1'b0);
    probe_q.push_back('{kind: 0, m: -1, alias_bits: 0,
                      line: translate(line_va(1, 0, 0)) >> LINE_OFFSET_W});
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(seed);
    stb1_model = new(Cfg.stb1_entries, Cfg.stb2_entries);
    $display("csl_dbank unit test, seed %0d", seed);
    cycle = 0;
    next_lq = '0;
    next_sq = '0;
    inject = 1'b0;
    fill_delay_max = 12;
    hold_sources = 1'b0;
    issue_stream = 1'b0;
    clear_state();
    flush_cur = '0;
    step(4);
    @(negedge clk_i);
    rst_ni = 1'b1;
    step(2);

    test_alignment();
    test_probe();
    test_priority();
    test_write_buffer();
    test_adjacent();
    test_read_sent();
    test_alias();
    test_alias_read();
    test_fill_error();
    test_fill_probe();
    test_probe_over_store();
    test_stb1();
    test_stb2_full_flush();
    test_random(RandomCycles, 1'b1);

    $display("coverage: hits %0d misses %0d fills %0d probes %0d stores %0d flushes %0d",
             cover_hit, cover_miss, cover_fill, cover_probe, cover_wb, cover_flush);
    $display("coverage: returns %0d translation misses %0d adjacent pairs %0d alias copies %0d",
             cover_return, cover_tlb_miss, cover_adjacent, cover_alias_look);
    $display("coverage: STB1 loads %0d (all bytes %0d, with other bytes %0d, missed %0d)",
             cover_stb1_bytes, cover_stb1_only, cover_stb1_mixed, cover_stb1_partial_miss);
    $display("coverage: skip_stb1 loads %0d, nfs stores %0d, STB1 leaves %0d, evictions %0d",
             cover_skip, cover_nfs, cover_stb1_leave, stb1_model.evictions);
    $display("coverage: STB2 peak %0d stores, flushes at the tail of a full STB2 %0d", stb2_peak,
             cover_stb2_full);
    if (cover_stb1_only == 0 || cover_stb1_mixed == 0 || cover_stb1_partial_miss == 0 ||
        cover_skip == 0 || cover_nfs == 0 || cover_stb1_leave == 0) begin
      $fatal(1, "an STB1 cover point was not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
