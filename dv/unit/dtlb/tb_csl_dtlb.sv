// Data TLB testbench

module tb_csl_dtlb;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Ports = SLICES;
  localparam int Walks = Cfg.walks;
  localparam int Timeout = 3000;
  localparam longint Never = -1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [Ports-1:0] lookup_valid;
  csl_uop_t [Ports-1:0] lookup_uop;
  csl_tlb_rsp_t [Ports-1:0] rsp;
  csl_xlate_t xlate;
  logic agu_translate;
  logic sfence_valid;
  logic sfence_ready;
  csl_sfence_t sfence;
  logic ptw_req_valid;
  logic ptw_req_ready;
  csl_ptw_req_t ptw_req;
  logic ptw_rsp_valid;
  csl_ptw_rsp_t ptw_rsp;
  logic walk_done_valid;
  walk_id_t walk_done_id;
  logic walk_done_fault;
  logic walk_done_access;

  csl_dtlb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lookup_valid_i    (lookup_valid),
      .lookup_uop_i      (lookup_uop),
      .rsp_o             (rsp),
      .xlate_i           (xlate),
      .translate_o       (agu_translate),
      .sfence_valid_i    (sfence_valid),
      .sfence_ready_o    (sfence_ready),
      .sfence_i          (sfence),
      .ptw_req_valid_o   (ptw_req_valid),
      .ptw_req_ready_i   (ptw_req_ready),
      .ptw_req_o         (ptw_req),
      .ptw_rsp_valid_i   (ptw_rsp_valid),
      .ptw_rsp_i         (ptw_rsp),
      .walk_done_valid_o (walk_done_valid),
      .walk_done_id_o    (walk_done_id),
      .walk_done_fault_o (walk_done_fault),
      .walk_done_access_o(walk_done_access)
  );

  always #5 clk = ~clk;

  // Page table of the testbench
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic d;
    logic a;
    logic u;
    logic x;
    logic w;
    logic r;
  } leaf_t;

  typedef struct {
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    bit global_page;
    page_size_e size;
    bit access_fault;
    leaf_t leaf;
    leaf_t previous;
    longint changed;
    longint installed;
    longint required_install;
    longint removed;
  } map_t;

  map_t maps[$];

  // Outstanding walks seen on the walker port
  typedef struct {
    bit busy;
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    int map;
    leaf_t leaf;
    longint allocated;
    bit possibly_stale;
    bit surely_stale;
    bit stale;
    longint due;
  } walk_t;

  walk_t walks[Walks];
  longint first_answer[Walks];

  // Lookups in flight and waiting µops
  typedef struct {
    csl_uop_t uop;
    int tag;
  } access_t;

  typedef struct {
    access_t access;
    csl_xlate_t xlate;
    longint cycle;
    bit valid;
  } lookup_t;

  typedef struct {
    access_t access;
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    walk_id_t id;
    longint answer;
  } waiter_t;

  lookup_t in_flight[Ports];
  lookup_t answering[Ports];
  csl_xlate_t xlate_next;
  csl_xlate_t xlate_held;
  bit xlate_held_valid = 1'b0;
  bit fence_request = 1'b0;
  csl_sfence_t fence_value;
  typedef struct {
    longint cycle;
    csl_sfence_t value;
  } fence_t;
  fence_t fence_log[$];
  waiter_t waiting[$];
  access_t retry[$];
  int walk_done_expected_id;
  bit walk_done_expected;
  bit walk_done_expected_fault;
  bit walk_done_expected_access;

  longint cycle = 0;
  int seed = 1;
  int next_tag = 0;
  longint hits = 0;
  longint misses = 0;
  longint faults = 0;
  longint walk_requests = 0;
  longint installs = 0;
  longint fences = 0;
  longint stale_walks = 0;
  longint fallback_wakes = 0;
  longint shared_faults = 0;
  longint required_checks = 0;
  int reason_count[string];
  bit capacity_mode = 1'b0;
  bit debug = 1'b0;

  // Phase knobs
  int lookup_percent = 50;
  int ptw_ready_percent = 70;
  int min_latency = 2;
  int max_latency = 30;
  bit walker_hold = 1'b0;
  bit lookups_on = 1'b1;
  int xlate_change_percent = 5;
  int fence_percent = 0;
  int map_pick_limit = 0;

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit in_page(logic [VPN_W-1:0] base, page_size_e size, logic [VPN_W-1:0] vpn);
    int low;
    low = (size == PAGE_1G) ? 18 : (size == PAGE_2M) ? 9 : 0;
    return (base >> low) == (vpn >> low);
  endfunction

  function automatic int translate(logic [ASID_W-1:0] asid, logic [VPN_W-1:0] vpn);
    int found;
    found = -1;
    foreach (maps[m]) begin
      if ((maps[m].global_page || maps[m].asid == asid) && in_page(
              maps[m].vpn, maps[m].size, vpn
          )) begin
        if (found >= 0) $fatal(1, "testbench page table overlaps");
        found = m;
      end
    end
    return found;
  endfunction

  function automatic logic [PA_W-1:0] compose(leaf_t leaf, page_size_e size, logic [63:0] va);
    logic [PA_W-1:0] pa;
    pa = {leaf.ppn, va[11:0]};
    if (size == PAGE_2M) pa[20:0] = va[20:0];
    if (size == PAGE_1G) pa[29:0] = va[29:0];
    return pa;
  endfunction

  // Permission fault, with the reason counted
  function automatic bit denied(leaf_t leaf, bit is_store, csl_xlate_t x, output string reason);
    reason = "";
    if (!leaf.a) reason = "a clear";
    else if (is_store && !leaf.w) reason = "store without w";
    else if (is_store && !leaf.d) reason = "store with d clear";
    else if (!is_store && !leaf.r && !(leaf.x && x.mxr))
      reason = leaf.x ? "load x without mxr" : "load without r";
    else if (x.priv == PRIV_U && !leaf.u) reason = "user on supervisor page";
    else if (x.priv == PRIV_S && leaf.u && !x.sum) reason = "supervisor on user page";
    if (reason == "" && !is_store && !leaf.r && leaf.x && x.mxr) reason_count["load x with mxr"]++;
    if (reason == "" && x.priv == PRIV_S && leaf.u && x.sum)
      reason_count["supervisor on user page with sum"]++;
    return reason != "";
  endfunction

  function automatic bit fence_covers_map(csl_sfence_t f, map_t m);
    bit address;
    bit space;
    address = in_page(m.vpn, m.size, f.va[47:12]);
    space   = !m.global_page && m.asid == f.asid;
    return (!f.by_va || address) && (!f.by_asid || space);
  endfunction

  // A fence may cover a walk whose page size is not known yet
  function automatic bit fence_may_cover_walk(csl_sfence_t f, walk_t w);
    return (!f.by_va || w.vpn[35:18] == f.va[47:30]) && (!f.by_asid || w.asid == f.asid);
  endfunction

  function automatic bit entry_live(int m, longint at);
    return maps[m].installed != Never && maps[m].installed < at &&
        !(maps[m].removed > maps[m].installed && maps[m].removed < at);
  endfunction

  function automatic bit entry_required(int m, longint at);
    return !capacity_mode && maps[m].required_install != Never &&
        maps[m].required_install < at && maps[m].removed < maps[m].required_install;
  endfunction

  // Random leaf, mostly usable
  function automatic leaf_t random_leaf(page_size_e size);
    leaf_t leaf;
    leaf.ppn = {$urandom(), $urandom()};
    if (size == PAGE_2M) leaf.ppn[8:0] = '0;
    if (size == PAGE_1G) leaf.ppn[17:0] = '0;
    leaf.a = ($urandom_range(9) != 0);
    leaf.d = ($urandom_range(5) != 0);
    leaf.u = $urandom_range(1);
    leaf.x = $urandom_range(1);
    leaf.r = ($urandom_range(4) != 0);
    leaf.w = leaf.r && $urandom_range(1);
    return leaf;
  endfunction

  function automatic void add_map(logic [VPN_W-1:0] vpn, logic [ASID_W-1:0] asid, bit global_page,
                                  page_size_e size, bit access_fault);
    map_t m;
    m.vpn = vpn;
    m.asid = asid;
    m.global_page = global_page;
    m.size = size;
    m.access_fault = access_fault;
    m.leaf = random_leaf(size);
    m.previous = m.leaf;
    m.changed = Never;
    m.installed = Never;
    m.required_install = Never;
    m.removed = Never;
    maps.push_back(m);
  endfunction

  // Build the address space: regions by 1 GiB index, pages of every size
  task automatic build_maps(int extra_pages);
    maps.delete();
    add_map({18'd5, 18'd0}, 16'd1, 1'b0, PAGE_1G, 1'b0);
    add_map({18'd5, 18'd0}, 16'd2, 1'b0, PAGE_1G, 1'b0);
    add_map({18'd6, 18'd0}, 16'd0, 1'b1, PAGE_1G, 1'b0);
    add_map({18'h3ffff, 18'd0}, 16'd3, 1'b0, PAGE_1G, 1'b0);
    for (int i = 0; i < 6; i++) add_map({18'd7, 9'(i), 9'd0}, 16'd1, 1'b0, PAGE_2M, 1'b0);
    for (int i = 0; i < 3; i++) add_map({18'd7, 9'(i), 9'd0}, 16'd2, 1'b0, PAGE_2M, 1'b0);
    for (int i = 8; i < 10; i++) add_map({18'd7, 9'(i), 9'd0}, 16'd0, 1'b1, PAGE_2M, 1'b0);
    for (int i = 0; i < 8; i++) add_map({18'd8, 9'd1, 9'(i)}, 16'd1, 1'b0, PAGE_4K, 1'b0);
    for (int i = 0; i < 5; i++) add_map({18'd8, 9'd1, 9'(i)}, 16'd2, 1'b0, PAGE_4K, 1'b0);
    for (int i = 0; i < 4; i++) add_map({18'd8, 9'd1, 9'(i)}, 16'd3, 1'b0, PAGE_4K, 1'b0);
    for (int i = 0; i < 4; i++) add_map({18'd8, 9'd3, 9'(i)}, 16'd0, 1'b1, PAGE_4K, 1'b0);
    for (int i = 0; i < 3; i++) add_map({18'd8, 9'd4, 9'(i)}, 16'd1, 1'b0, PAGE_4K, 1'b1);
    for (int i = 0; i < extra_pages; i++)
      add_map({18'd10, 9'(i / 8), 9'(i % 8)}, 16'd1, 1'b0, PAGE_4K, 1'b0);
  endtask

  // Pick an address: mapped pages, unmapped pages and non-canonical ones
  function automatic access_t make_access();
    access_t access;
    logic [VPN_W-1:0] vpn;
    logic [63:0] va;
    int pick;
    int m;
    pick = $urandom_range(99);
    if (pick < 8) begin
      vpn = {18'd9, 18'($urandom_range(3))};
    end else begin
      m   = $urandom_range((map_pick_limit > 0 ? map_pick_limit : maps.size()) - 1);
      vpn = maps[m].vpn;
      if (maps[m].size == PAGE_1G) vpn[17:0] = 18'($urandom_range(3) * 70001);
      if (maps[m].size == PAGE_2M) vpn[8:0] = 9'($urandom_range(3) * 131);
    end
    va = {{16{vpn[35]}}, vpn, 12'($urandom())};
    if ($urandom_range(99) < 3) va[60] = ~va[60];
    access.uop = csl_uop_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    access.uop.va = va;
    // The address unit may have seen either mode when the part left E1
    access.uop.agu_fault = !((va[63:47] == '0) || (va[63:47] == '1)) && $urandom_range(1);
    pick = $urandom_range(99);
    access.uop.kind = (pick < 5) ? UOP_RETURN : (pick < 55) ? UOP_LOAD : UOP_STORE;
    access.tag = next_tag++;
    return access;
  endfunction

  function automatic csl_xlate_t random_xlate();
    csl_xlate_t x;
    int pick;
    x.sv48 = ($urandom_range(19) != 0);
    pick   = $urandom_range(19);
    x.priv = (pick == 0) ? PRIV_M : (pick < 8) ? PRIV_U : PRIV_S;
    x.asid = 16'($urandom_range(1, 3));
    x.sum  = $urandom_range(1);
    x.mxr  = $urandom_range(1);
    return x;
  endfunction

  // Expected answer of one lookup
  task automatic check_answer(int port, lookup_t look, csl_tlb_rsp_t got);
    logic [63:0] va;
    bit is_store;
    bit translate_on;
    int m;
    string reason;
    bit fault;
    logic [PA_W-1:0] pa_new;
    logic [PA_W-1:0] pa_old;
    bit fault_old;
    bit old_ok;
    va = look.access.uop.va;
    is_store = look.access.uop.kind == UOP_STORE;
    translate_on = look.xlate.sv48 && look.xlate.priv != PRIV_M;
    if (look.access.uop.kind == UOP_RETURN) begin
      if (!got.hit || got.miss || got.fault)
        $fatal(1, "cycle %0d port %0d: return not a clean hit", cycle, port);
      return;
    end
    // An address outside the Sv48 range follows the mode that agu_fault carries
    if (look.access.uop.agu_fault) begin
      if (!got.hit || got.miss || !got.fault || got.cause != (is_store ? CauseStorePage : CauseLoadPage)) begin
        $fatal(1, "cycle %0d port %0d: non-canonical va %h not a page fault", cycle, port, va);
      end
      if (translate_on) reason_count["non-canonical"]++;
      else reason_count["non-canonical, translation off since"]++;
      return;
    end
    if (!translate_on || (va[63:47] != '0 && va[63:47] != '1)) begin
      if (!got.hit || got.miss || got.pa != va[55:0] || got.fault != (va[63:56] != 0) ||
          (got.fault && got.cause != (is_store ? CauseStoreAccess : CauseLoadAccess))) begin
        $fatal(1, "cycle %0d port %0d: bare answer wrong for va %h", cycle, port, va);
      end
      if (got.fault) reason_count["bare high bits"]++;
      if (translate_on) reason_count["non-canonical, translation on since"]++;
      return;
    end
    m = translate(look.xlate.asid, va[47:12]);
    if (got.hit == got.miss)
      $fatal(1, "cycle %0d port %0d: hit %b miss %b", cycle, port, got.hit, got.miss);
    if (got.hit) begin
      hits++;
      if (m < 0)
        $fatal(
            1,
            "cycle %0d port %0d: hit on unmapped va %h asid %0d",
            cycle,
            port,
            va,
            look.xlate.asid
        );
      if (!entry_live(m, look.cycle)) begin
        $fatal(1,
               "cycle %0d port %0d: hit on va %h with no live install (installed %0d removed %0d)",
               cycle, port, va, maps[m].installed, maps[m].removed);
      end
      fault_old = denied(maps[m].previous, is_store, look.xlate, reason);
      fault = denied(maps[m].leaf, is_store, look.xlate, reason);
      pa_new = compose(maps[m].leaf, maps[m].size, va);
      pa_old = compose(maps[m].previous, maps[m].size, va);
      old_ok = look.cycle <= maps[m].changed;
      if (!((got.fault == fault && (fault || got.pa == pa_new)) ||
            (old_ok && got.fault == fault_old && (fault_old || got.pa == pa_old)))) begin
        $display("  want pa %h fault %b, got pa %h fault %b", pa_new, fault, got.pa, got.fault);
        $fatal(1, "cycle %0d port %0d: wrong translation of va %h", cycle, port, va);
      end
      if (got.fault) begin
        faults++;
        if (reason != "") reason_count[reason]++;
        if (got.cause != (is_store ? CauseStorePage : CauseLoadPage))
          $fatal(1, "cycle %0d: wrong cause", cycle);
      end
    end else begin
      misses++;
      if (m >= 0 && entry_required(m, look.cycle)) begin
        $fatal(1, "cycle %0d port %0d: miss on va %h installed at %0d", cycle, port, va,
               maps[m].required_install);
      end
      if (m >= 0 && entry_live(m, look.cycle)) required_checks++;
      if (first_answer[got.walk_id] == Never) first_answer[got.walk_id] = cycle;
      waiting.push_back('{look.access, va[47:12], look.xlate.asid, got.walk_id, cycle});
    end
  endtask

  // Cycle model
  always @(posedge clk) begin
    string reason;
    bit shared;
    if (!rst_n) begin
      if (ptw_req_valid || walk_done_valid || sfence_ready)
        $fatal(1, "cycle %0d: activity in reset", cycle);
      for (int p = 0; p < Ports; p++) begin
        in_flight[p].valid = 1'b0;
        answering[p].valid = 1'b0;
      end
    end else begin
      // The mode given to the address unit is the one of this cycle's lookups
      if (xlate_held_valid && agu_translate != (xlate_held.sv48 && xlate_held.priv != PRIV_M)) begin
        $fatal(1, "cycle %0d: translate_o %b for sv48 %b priv %0d", cycle, agu_translate,
               xlate_held.sv48, xlate_held.priv);
      end

      // Answers of the lookups two edges back
      for (int p = 0; p < Ports; p++) begin
        if (answering[p].valid) check_answer(p, answering[p], rsp[p]);
      end

      // A walk named for another page ends without its fault
      if (walk_done_expected) begin
        shared = 1'b0;
        foreach (waiting[i]) begin
          if (waiting[i].id == walk_done_expected_id &&
              (waiting[i].vpn != walks[walk_done_expected_id].vpn ||
               waiting[i].asid != walks[walk_done_expected_id].asid)) begin
            shared = 1'b1;
          end
        end
        if (shared && (walk_done_expected_fault || walk_done_expected_access)) shared_faults++;
        if (shared || walks[walk_done_expected_id].stale) begin
          walk_done_expected_fault  = 1'b0;
          walk_done_expected_access = 1'b0;
        end
      end

      // Walk end broadcast
      if (walk_done_valid != walk_done_expected ||
          (walk_done_expected && (walk_done_id != walk_done_expected_id ||
                                  walk_done_fault != walk_done_expected_fault ||
                                  walk_done_access != walk_done_expected_access))) begin
        $fatal(1, "cycle %0d: walk end %b id %0d fault %b access %b, expected %b id %0d", cycle,
               walk_done_valid, walk_done_id, walk_done_fault, walk_done_access,
               walk_done_expected, walk_done_expected_id);
      end
      walk_done_expected = 1'b0;
      if (walk_done_valid) begin
        for (int i = waiting.size() - 1; i >= 0; i--) begin
          if (waiting[i].id == walk_done_id && waiting[i].answer <= cycle) begin
            if (waiting[i].vpn == walks[walk_done_id].vpn && waiting[i].asid == walks[walk_done_id].asid &&
                (walk_done_fault || walk_done_access)) begin
              reason_count[walk_done_fault?"walk page fault" : "walk access fault"]++;
            end else begin
              if (waiting[i].vpn != walks[walk_done_id].vpn) fallback_wakes++;
              retry.push_back(waiting[i].access);
            end
            waiting.delete(i);
          end
        end
        walks[walk_done_id].busy   = 1'b0;
        first_answer[walk_done_id] = Never;
      end

      // Walk requests
      if (ptw_req_valid && ptw_req_ready) begin
        walk_t w;
        if (walks[ptw_req.id].busy)
          $fatal(1, "cycle %0d: walk id %0d reused while busy", cycle, ptw_req.id);
        for (int i = 0; i < Walks; i++) begin
          if (walks[i].busy && !walks[i].possibly_stale && walks[i].vpn == ptw_req.vpn &&
              walks[i].asid == ptw_req.asid) begin
            $fatal(1, "cycle %0d: second walk of vpn %h while walk %0d is live", cycle,
                   ptw_req.vpn, i);
          end
        end
        w.busy = 1'b1;
        w.vpn = ptw_req.vpn;
        w.asid = ptw_req.asid;
        w.map = translate(ptw_req.asid, ptw_req.vpn);
        w.leaf = (w.map >= 0) ? maps[w.map].leaf : '0;
        w.allocated = (first_answer[ptw_req.id] == Never) ? cycle : first_answer[ptw_req.id] - 1;
        w.possibly_stale = 1'b0;
        w.surely_stale = 1'b0;
        w.stale = 1'b0;
        foreach (fence_log[i]) begin
          if (fence_log[i].cycle > w.allocated && fence_may_cover_walk(fence_log[i].value, w)) begin
            w.stale = 1'b1;
          end
          if (fence_log[i].cycle >= w.allocated && fence_may_cover_walk(
                  fence_log[i].value, w
              )) begin
            w.possibly_stale = 1'b1;
          end
          if (fence_log[i].cycle > w.allocated && w.map >= 0 && fence_covers_map(
                  fence_log[i].value, maps[w.map]
              )) begin
            w.surely_stale = 1'b1;
          end
        end
        w.due = cycle + $urandom_range(max_latency, min_latency);
        walks[ptw_req.id] = w;
        walk_requests++;
        if (debug)
          $display(
              "cycle %0d req id %0d vpn %h asid %0d map %0d alloc %0d possibly %b surely %b",
              cycle,
              ptw_req.id,
              ptw_req.vpn,
              ptw_req.asid,
              w.map,
              w.allocated,
              w.possibly_stale,
              w.surely_stale
          );
      end

      // Fences
      if (sfence_valid && sfence_ready) begin
        fences++;
        fence_log.push_back('{cycle, sfence});
        if (fence_log.size() > 256) void'(fence_log.pop_front());
        foreach (maps[m]) if (fence_covers_map(sfence, maps[m])) maps[m].removed = cycle;
        if (debug)
          $display(
              "cycle %0d fence va %h asid %0d by_va %b by_asid %b",
              cycle,
              sfence.va,
              sfence.asid,
              sfence.by_va,
              sfence.by_asid
          );
        for (int i = 0; i < Walks; i++) begin
          if (walks[i].busy) begin
            if (fence_may_cover_walk(sfence, walks[i])) begin
              walks[i].possibly_stale = 1'b1;
              walks[i].stale = 1'b1;
            end
            if (walks[i].map >= 0 && fence_covers_map(sfence, maps[walks[i].map])) begin
              walks[i].surely_stale = 1'b1;
            end
          end
        end
      end

      // Walker answer of this cycle installs at its end
      if (ptw_rsp_valid) begin
        walk_t w;
        w = walks[ptw_rsp.id];
        walk_done_expected = 1'b1;
        if (debug)
          $display(
              "cycle %0d rsp id %0d possibly %b surely %b",
              cycle,
              ptw_rsp.id,
              walks[ptw_rsp.id].possibly_stale,
              walks[ptw_rsp.id].surely_stale
          );
        walk_done_expected_id = ptw_rsp.id;
        walk_done_expected_fault = ptw_rsp.page_fault;
        walk_done_expected_access = ptw_rsp.access_fault;
        if (w.surely_stale || w.possibly_stale) stale_walks++;
        if (!ptw_rsp.page_fault && !ptw_rsp.access_fault && !w.surely_stale) begin
          // A second walk in the same superpage keeps the page live
          if (maps[w.map].installed == Never || maps[w.map].removed >= maps[w.map].installed) begin
            maps[w.map].installed = cycle;
          end
          if (debug) $display("cycle %0d install map %0d from walk %0d", cycle, w.map, ptw_rsp.id);
          if (!w.possibly_stale && (maps[w.map].required_install == Never ||
                                    maps[w.map].removed >= maps[w.map].required_install)) begin
            maps[w.map].required_install = cycle;
          end
          installs++;
        end
      end
    end

    cycle++;
    for (int p = 0; p < Ports; p++) answering[p] = in_flight[p];

    // Drive translation settings and fences
    if (xlate_change_percent > 0 && $urandom_range(99) < xlate_change_percent)
      xlate_next = random_xlate();
    xlate_held = xlate;
    xlate_held_valid = rst_n;
    xlate <= xlate_next;
    if (!(sfence_valid && !sfence_ready)) begin
      sfence_valid <= 1'b0;
      if (fence_request) begin
        sfence_valid <= 1'b1;
        sfence <= fence_value;
        fence_request = 1'b0;
      end else if (rst_n && fence_percent > 0 && $urandom_range(999) < fence_percent) begin
        random_fence();
      end
    end

    // Drive the walker answer
    ptw_rsp_valid <= 1'b0;
    ptw_rsp <= csl_ptw_rsp_t'(random64());
    if (rst_n && !walker_hold) begin
      int due[$];
      due.delete();
      for (int i = 0; i < Walks; i++) begin
        if (walks[i].busy && walks[i].due <= cycle && !(ptw_rsp_valid && ptw_rsp.id == walk_id_t'(i)))
          due.push_back(i);
      end
      if (due.size() > 0) begin
        int i;
        csl_ptw_rsp_t r;
        i = due[$urandom_range(due.size()-1)];
        r = csl_ptw_rsp_t'(random64());
        r.id = walk_id_t'(i);
        r.page_fault = 1'b0;
        r.access_fault = 1'b0;
        if (walks[i].map < 0) begin
          r.page_fault = 1'b1;
        end else if (maps[walks[i].map].access_fault) begin
          r.access_fault = 1'b1;
        end else begin
          r.ppn = walks[i].leaf.ppn;
          r.page_size = maps[walks[i].map].size;
          r.g = maps[walks[i].map].global_page;
          r.d = walks[i].leaf.d;
          r.a = walks[i].leaf.a;
          r.u = walks[i].leaf.u;
          r.x = walks[i].leaf.x;
          r.w = walks[i].leaf.w;
          r.r = walks[i].leaf.r;
        end
        walks[i].due = 64'h7fffffffffffffff;
        ptw_rsp_valid <= 1'b1;
        ptw_rsp <= r;
      end
    end
    ptw_req_ready <= ($urandom_range(99) < ptw_ready_percent);

    // Drive lookups, retries first
    for (int p = 0; p < Ports; p++) begin
      in_flight[p].valid = 1'b0;
      lookup_valid[p] <= 1'b0;
      lookup_uop[p]   <= csl_uop_t'({random64(), random64(), random64()});
      if (rst_n && $urandom_range(99) < lookup_percent) begin
        access_t a;
        bit have;
        have = 1'b0;
        if (retry.size() > 0) begin
          a = retry.pop_front();
          have = 1'b1;
        end else if (lookups_on) begin
          a = make_access();
          have = 1'b1;
        end
        if (have) begin
          in_flight[p].valid  = 1'b1;
          in_flight[p].access = a;
          in_flight[p].cycle  = cycle;
          in_flight[p].xlate  = xlate;
          lookup_valid[p] <= 1'b1;
          lookup_uop[p]   <= a.uop;
        end
      end
    end
  end

  // Change one page and fence it, or fence without a change
  task automatic random_fence();
    csl_sfence_t f;
    int m;
    int kind;
    m = $urandom_range(maps.size() - 1);
    kind = $urandom_range(3);
    f.by_va = kind[0];
    f.by_asid = kind[1];
    f.va = {{16{maps[m].vpn[35]}}, maps[m].vpn, 12'($urandom())};
    f.asid = maps[m].global_page ? 16'($urandom_range(1, 3)) : maps[m].asid;
    if (fence_covers_map(f, maps[m]) && $urandom_range(1)) begin
      maps[m].previous = maps[m].leaf;
      maps[m].leaf = random_leaf(maps[m].size);
      maps[m].changed = cycle;
    end
    sfence_valid <= 1'b1;
    sfence <= f;
  endtask

  task automatic wait_idle(string name);
    int waited;
    bit was_on;
    waited = 0;
    was_on = lookups_on;
    lookups_on = 1'b0;
    while (waiting.size() != 0 || retry.size() != 0 || (|lookup_valid) || walks_busy() != 0 ||
           flight_count() != 0 ||
           sfence_valid || fence_request) begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) begin
        foreach (waiting[i]) begin
          $display("  waiting va vpn %h on walk %0d since %0d", waiting[i].vpn, waiting[i].id,
                   waiting[i].answer);
        end
        $fatal(1, "%s: %0d µops never woken", name, waiting.size());
      end
    end
    repeat (3) @(posedge clk);
    lookups_on = was_on;
    $display(
        "%s: done at cycle %0d, hits %0d, misses %0d, faults %0d, walks %0d, installs %0d, fences %0d, stale %0d",
        name, cycle, hits, misses, faults, walk_requests, installs, fences, stale_walks);
  endtask

  function automatic int flight_count();
    int n;
    n = 0;
    for (int p = 0; p < Ports; p++) n += int'(in_flight[p].valid) + int'(answering[p].valid);
    return n;
  endfunction

  function automatic int walks_busy();
    int n;
    n = 0;
    for (int i = 0; i < Walks; i++) n += int'(walks[i].busy);
    return n;
  endfunction

  // Send one access on one port in the next cycle
  task automatic send(int port, logic [63:0] va, uop_kind_e kind);
    access_t a;
    a.uop = '0;
    a.uop.va = va;
    a.uop.kind = kind;
    a.uop.agu_fault = !((va[63:47] == '0) || (va[63:47] == '1));
    a.tag = next_tag++;
    retry.push_back(a);
  endtask

  function automatic logic [63:0] va_of(int m, logic [11:0] offset);
    return {{16{maps[m].vpn[35]}}, maps[m].vpn, offset};
  endfunction

  // Directed: each page size, ASIDs and a global page
  task automatic page_sizes();
    csl_xlate_t x;
    longint requests;
    x = '{sv48: 1'b1, asid: 16'd1, priv: PRIV_S, sum: 1'b1, mxr: 1'b0};
    xlate_change_percent = 0;
    xlate_next = x;
    lookup_percent = 100;
    @(posedge clk);
    foreach (maps[m]) maps[m].leaf.a = 1'b1;
    send(0, va_of(0, 12'h123), UOP_LOAD);
    send(1, va_of(4, 12'h456), UOP_LOAD);
    send(2, va_of(15, 12'h789), UOP_STORE);
    send(3, va_of(32, 12'h0ab), UOP_LOAD);
    wait_idle("one page of each size");
    for (int i = 0; i < 4; i++) begin
      send(i, va_of(0, 12'(i)), UOP_LOAD);
      send(i, va_of(4, 12'(i)), UOP_LOAD);
      send(i, va_of(15, 12'(i)), UOP_LOAD);
    end
    requests = walk_requests;
    wait_idle("hits after install");
    if (walk_requests != requests) $fatal(1, "installed pages walked again");

    // Same page in another address space, global page shared
    x.asid = 16'd2;
    xlate_next = x;
    @(posedge clk);
    requests = walk_requests;
    send(0, va_of(1, 12'h123), UOP_LOAD);
    send(1, va_of(32, 12'h321), UOP_LOAD);
    wait_idle("asid 2");
    if (walk_requests != requests + 1)
      $fatal(1, "asid 2: expected one walk, saw %0d", walk_requests - requests);
  endtask

  // Directed: four ports miss on one page for several cycles
  task automatic merged_misses();
    longint requests;
    int m;
    m = 24;
    requests = walk_requests;
    walker_hold = 1'b1;
    for (int c = 0; c < 3; c++)
      for (int p = 0; p < Ports; p++) send(p, va_of(m, 12'(16 * p + c)), UOP_LOAD);
    repeat (12) @(posedge clk);
    walker_hold = 1'b0;
    wait_idle("merged misses");
    if (walk_requests != requests + 1)
      $fatal(1, "merged misses: %0d walks", walk_requests - requests);
  endtask

  // Directed: a walk outstanding at a covering fence is not installed
  task automatic stale_walk();
    longint requests;
    int m;
    csl_sfence_t f;
    m = 25;
    requests = walk_requests;
    walker_hold = 1'b1;
    send(0, va_of(m, 12'h010), UOP_LOAD);
    repeat (8) @(posedge clk);
    if (walk_requests != requests + 1) $fatal(1, "stale walk: walk not requested");
    maps[m].previous = maps[m].leaf;
    maps[m].leaf = random_leaf(maps[m].size);
    maps[m].leaf.a = 1'b1;
    maps[m].leaf.r = 1'b1;
    maps[m].changed = cycle + 2;
    f = '{by_va: 1'b1, by_asid: 1'b1, va: va_of(m, 12'h0), asid: maps[m].asid};
    fence_value = f;
    fence_request = 1'b1;
    repeat (3) @(posedge clk);
    send(1, va_of(m, 12'h020), UOP_LOAD);
    repeat (6) @(posedge clk);
    if (walk_requests != requests + 2)
      $fatal(1, "stale walk: the new miss merged into the stale walk");
    walker_hold = 1'b0;
    wait_idle("stale walk");
    if (maps[m].installed == Never) $fatal(1, "stale walk: page never installed");
  endtask

  // Directed: fence kinds against installed pages
  task automatic fence_kinds();
    csl_xlate_t x;
    longint requests;
    x = '{sv48: 1'b1, asid: 16'd1, priv: PRIV_S, sum: 1'b1, mxr: 1'b1};
    xlate_next = x;
    @(posedge clk);
    for (int kind = 0; kind < 4; kind++) begin
      csl_sfence_t f;
      send(0, va_of(0, 12'h1), UOP_LOAD);
      send(1, va_of(2, 12'h2), UOP_LOAD);
      send(2, va_of(15, 12'h3), UOP_LOAD);
      send(3, va_of(16, 12'h4), UOP_LOAD);
      wait_idle("fence setup");
      f.by_va = kind[0];
      f.by_asid = kind[1];
      f.va = va_of(15, 12'h0);
      f.asid = 16'd1;
      fence_value = f;
      fence_request = 1'b1;
      repeat (3) @(posedge clk);
      requests = walk_requests;
      send(0, va_of(0, 12'h1), UOP_LOAD);
      send(1, va_of(2, 12'h2), UOP_LOAD);
      send(2, va_of(15, 12'h3), UOP_LOAD);
      send(3, va_of(16, 12'h4), UOP_LOAD);
      wait_idle($sformatf("fence by_va %0d by_asid %0d", f.by_va, f.by_asid));
      // All: four walks, ASID: three (global kept), address: one, both: one
      if (walk_requests - requests != ((kind == 0) ? 4 : (kind == 2) ? 3 : 1)) begin
        $fatal(1, "fence kind %0d: %0d walks after the fence", kind, walk_requests - requests);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    $display("dtlb testbench, seed %0d", seed);
    for (int i = 0; i < Walks; i++) begin
      walks[i].busy   = 1'b0;
      first_answer[i] = Never;
    end
    foreach (in_flight[p]) in_flight[p].valid = 1'b0;
    lookup_valid = '0;
    lookup_uop = '0;
    sfence_valid = 1'b0;
    sfence = '0;
    ptw_req_ready = 1'b0;
    ptw_rsp_valid = 1'b0;
    ptw_rsp = '0;
    xlate = '0;
    xlate_next = '0;
    walk_done_expected = 1'b0;
    build_maps(0);
    lookups_on = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    page_sizes();
    merged_misses();
    stale_walk();
    fence_kinds();

    // Random traffic without fences
    lookups_on = 1'b1;
    lookup_percent = 40;
    xlate_change_percent = 5;
    repeat (6000) @(posedge clk);
    wait_idle("random");

    // Random traffic with fences and page changes
    fence_percent = 20;
    repeat (12000) @(posedge clk);
    fence_percent = 0;
    wait_idle("random with fences");

    // Reset in mid-traffic, then a lookup in the first cycle after reset
    fence_percent = 10;
    repeat (500) @(posedge clk);
    fence_percent = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    waiting.delete();
    retry.delete();
    for (int i = 0; i < Walks; i++) begin
      walks[i].busy   = 1'b0;
      first_answer[i] = Never;
    end
    foreach (maps[m]) begin
      maps[m].installed = Never;
      maps[m].required_install = Never;
      maps[m].removed = Never;
    end
    walk_done_expected = 1'b0;
    fence_log.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2000) @(posedge clk);
    wait_idle("reset in traffic");

    // Capacity: more pages than entries
    lookups_on = 1'b0;
    build_maps(80);
    fence_value   = '0;
    fence_request = 1'b1;
    repeat (4) @(posedge clk);
    lookups_on = 1'b1;
    capacity_mode = 1'b1;
    repeat (8000) @(posedge clk);
    wait_idle("capacity");

    foreach (reason_count[r]) $display("  %s: %0d", r, reason_count[r]);
    begin
      string needed[$] = '{
          "a clear",
          "store without w",
          "store with d clear",
          "load without r",
          "load x without mxr",
          "load x with mxr",
          "user on supervisor page",
          "supervisor on user page",
          "supervisor on user page with sum",
          "walk page fault",
          "walk access fault",
          "non-canonical",
          "non-canonical, translation off since",
          "non-canonical, translation on since",
          "bare high bits"
      };
      foreach (needed[i]) begin
        if (!reason_count.exists(needed[i])) $fatal(1, "case never seen: %s", needed[i]);
      end
    end
    $display("faulting walks ended clean for waiters of other pages: %0d", shared_faults);
    if (stale_walks == 0 || fallback_wakes == 0 || installs == 0 || shared_faults == 0) begin
      $fatal(1, "a case was never exercised: stale %0d fallback %0d", stale_walks, fallback_wakes);
    end
    $display(
        "TEST PASSED dtlb seed %0d: %0d hits, %0d misses, %0d walks, %0d fences, %0d fallback wakes",
        seed, hits, misses, walk_requests, fences, fallback_wakes);
    $finish;
  end

endmodule
