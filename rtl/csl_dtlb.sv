// Data TLB

module csl_dtlb
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    // Assertions disable on the reset, which lint counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic         [SLICES-1:0] lookup_valid_i,
    input  csl_uop_t     [SLICES-1:0] lookup_uop_i,
    output csl_tlb_rsp_t [SLICES-1:0] rsp_o,
    input  csl_xlate_t                xlate_i,
    output logic                      translate_o,

    input  logic        sfence_valid_i,
    output logic        sfence_ready_o,
    input  csl_sfence_t sfence_i,

    output logic         ptw_req_valid_o,
    input  logic         ptw_req_ready_i,
    output csl_ptw_req_t ptw_req_o,
    input  logic         ptw_rsp_valid_i,
    input  csl_ptw_rsp_t ptw_rsp_i,

    output logic     walk_done_valid_o,
    output walk_id_t walk_done_id_o,
    output logic     walk_done_fault_o,
    output logic     walk_done_access_o
);

  localparam int unsigned Entries = Cfg.dtlb_entries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Walks = Cfg.walks;
  localparam int unsigned WalkCountW = $clog2(Walks + 1);
  localparam int unsigned Ports = SLICES;
  localparam int unsigned VpnLsb = PAGE_OFFSET_W;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned MegaOffsetW = PAGE_OFFSET_W + LevelBits;
  localparam int unsigned GigaOffsetW = PAGE_OFFSET_W + 2 * LevelBits;
  localparam int unsigned BareTopLsb = PA_W;
  localparam int unsigned CanonicalLsb = 47;

  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [ASID_W-1:0] asid_t;
  typedef logic [EntryW-1:0] entry_id_t;
  typedef logic [WalkCountW-1:0] walk_count_t;

  typedef struct packed {
    page_size_e       size;
    logic [PPN_W-1:0] ppn;
    logic             d;
    logic             a;
    logic             u;
    logic             x;
    logic             w;
    logic             r;
  } leaf_t;

  typedef struct packed {
    vpn_t  vpn;
    asid_t asid;
    logic  g;
    leaf_t leaf;
  } entry_t;

  // Page match under the entry's size
  function automatic logic vpn_matches(vpn_t entry_vpn, page_size_e size, vpn_t vpn);
    logic giga;
    logic mega;
    logic page;
    giga = entry_vpn[VPN_W-1:2*LevelBits] == vpn[VPN_W-1:2*LevelBits];
    mega = (size == PAGE_1G) || (entry_vpn[2*LevelBits-1:LevelBits] == vpn[2*LevelBits-1:LevelBits]);
    page = (size != PAGE_4K) || (entry_vpn[LevelBits-1:0] == vpn[LevelBits-1:0]);
    return giga && mega && page;
  endfunction

  // Two entries that one lookup could hit together
  function automatic logic entries_overlap(vpn_t one_vpn, asid_t one_asid, logic one_g,
                                           page_size_e one_size, vpn_t other_vpn, asid_t other_asid,
                                           logic other_g, page_size_e other_size);
    page_size_e larger;
    logic same_space;
    larger = (one_size == PAGE_1G || other_size == PAGE_1G) ? PAGE_1G :
        (one_size == PAGE_2M || other_size == PAGE_2M) ? PAGE_2M : PAGE_4K;
    same_space = one_g || other_g || (one_asid == other_asid);
    return same_space && vpn_matches(one_vpn, larger, other_vpn);
  endfunction

  function automatic logic [CAUSE_W-1:0] page_cause(logic is_store);
    return is_store ? CauseStorePage : CauseLoadPage;
  endfunction

  function automatic logic [CAUSE_W-1:0] access_cause(logic is_store);
    return is_store ? CauseStoreAccess : CauseLoadAccess;
  endfunction

  // Entry array
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  entry_t [Entries-1:0] entry_q;
  entry_id_t replace_q;

  // Walk slots
  logic [Walks-1:0] busy_q;
  logic [Walks-1:0] stale_q;
  logic [Walks-1:0] sent_q;
  vpn_t [Walks-1:0] walk_vpn_q;
  asid_t [Walks-1:0] walk_asid_q;
  logic [Walks-1:0] busy_d;
  logic [Walks-1:0] stale_d;
  logic [Walks-1:0] sent_d;
  logic [Walks-1:0] shared_q;
  logic [Walks-1:0] shared_d;
  logic [Walks-1:0] named;
  logic fault_shared;
  vpn_t [Walks-1:0] walk_vpn_d;
  asid_t [Walks-1:0] walk_asid_d;

  // Walker request register
  logic request_valid_q;
  walk_id_t request_id_q;

  // Translation settings of the previous cycle
  csl_xlate_t xlate_q;

  // Lookup results
  logic active_q;
  logic translate;
  logic [Ports-1:0][Entries-1:0] hit_vector;
  logic [Ports-1:0] needs_walk;
  logic [Ports-1:0][Walks-1:0] merge_vector;
  logic [Ports-1:0] merged;
  walk_id_t [Ports-1:0] merge_id;
  logic [Ports-1:0] leads;
  logic [Ports-1:0][Ports-1:0] follows;
  walk_id_t [Ports-1:0] leader_id;
  walk_id_t [Ports-1:0] walk_id;
  csl_tlb_rsp_t [Ports-1:0] rsp_d;
  csl_tlb_rsp_t [Ports-1:0] rsp_q;

  // Fence decode
  logic sfence_fire;
  logic [Walks-1:0] fence_covers_walk;
  logic [Entries-1:0] fence_covers_entry;

  // Install decode
  logic install;
  entry_t install_entry;
  entry_id_t victim;
  logic any_free;
  entry_id_t first_free;

  // Register the translation settings, because the port arrives late in the
  // cycle and feeds every tag compare and the walk allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlate_q <= '0;
    end else begin
      xlate_q <= xlate_i;
    end
  end

  assign translate = xlate_q.sv48 && (xlate_q.priv != PRIV_M);

  // Look up the four ports
  for (genvar b = 0; b < Ports; b++) begin : g_lookup
    uop_kind_e kind;
    logic [XLEN-1:0] va;
    logic agu_fault;
    logic outside;
    vpn_t vpn;
    leaf_t hit_entry;
    logic hit;
    logic is_store;
    logic denied;

    assign kind = lookup_uop_i[b].kind;
    assign va = lookup_uop_i[b].va;
    assign agu_fault = lookup_uop_i[b].agu_fault;
    assign outside = !((&va[XLEN-1:CanonicalLsb]) || !(|va[XLEN-1:CanonicalLsb]));
    assign vpn = va[VpnLsb+VPN_W-1:VpnLsb];
    assign is_store = kind == UOP_STORE;

    for (genvar e = 0; e < Entries; e++) begin : g_match
      assign hit_vector[b][e] = valid_q[e] && vpn_matches(
          entry_q[e].vpn, entry_q[e].leaf.size, vpn
      ) && (entry_q[e].g || entry_q[e].asid == xlate_q.asid);
    end

    assign hit = |hit_vector[b];

    // Select the hit entry
    always_comb begin
      logic [$bits(leaf_t)-1:0] bits;
      bits = '0;
      for (int e = 0; e < Entries; e++) begin
        bits = bits | (entry_q[e].leaf & {$bits(leaf_t) {hit_vector[b][e]}});
      end
      hit_entry = leaf_t'(bits);
    end

    // Check permissions
    always_comb begin
      denied = !hit_entry.a;
      if (is_store) begin
        denied = denied || !hit_entry.w || !hit_entry.d;
      end else begin
        denied = denied || !(hit_entry.r || (hit_entry.x && xlate_q.mxr));
      end
      if (xlate_q.priv == PRIV_U) begin
        denied = denied || !hit_entry.u;
      end else begin
        denied = denied || (hit_entry.u && !xlate_q.sum);
      end
    end

    // Find a walk of the same page
    for (genvar w = 0; w < Walks; w++) begin : g_merge
      assign merge_vector[b][w] = busy_q[w] && !stale_q[w] && walk_vpn_q[w] == vpn &&
          walk_asid_q[w] == xlate_q.asid;
    end

    assign merged[b] = |merge_vector[b];
    // Walk only for an address inside the Sv48 range, whatever mode it took
    assign needs_walk[b] = lookup_valid_i[b] && active_q && kind != UOP_RETURN && translate &&
        !agu_fault && !outside && !hit;

    always_comb begin
      merge_id[b] = '0;
      for (int w = 0; w < Walks; w++) begin
        if (merge_vector[b][w]) begin
          merge_id[b] = walk_id_t'(w);
        end
      end
    end

    // Follow the lowest port that misses on the same page
    for (genvar j = 0; j < Ports; j++) begin : g_follow
      if (j < b) begin : g_lower
        assign follows[b][j] = needs_walk[j] && !merged[j] &&
            lookup_uop_i[j].va[VpnLsb+VPN_W-1:VpnLsb] == vpn;
      end else begin : g_other
        assign follows[b][j] = 1'b0;
      end
    end

    assign leads[b] = needs_walk[b] && !merged[b] && !(|follows[b]);

    always_comb begin
      walk_id[b] = leader_id[b];
      for (int j = Ports - 1; j >= 0; j--) begin
        if (follows[b][j]) begin
          walk_id[b] = leader_id[j];
        end
      end
      if (merged[b]) begin
        walk_id[b] = merge_id[b];
      end
    end

    // Form the answer. An address outside the Sv48 range takes its mode from agu_fault, which
    // the address unit set from this unit's settings when the part left E1. The part then sees
    // one mode even when xlate_i changed since, or when it replays without agu_fault.
    always_comb begin
      rsp_d[b] = '0;
      if (!lookup_valid_i[b] || !active_q) begin
        rsp_d[b] = '0;
      end else if (kind == UOP_RETURN) begin
        rsp_d[b].hit = 1'b1;
      end else if (agu_fault) begin
        rsp_d[b].hit   = 1'b1;
        rsp_d[b].fault = 1'b1;
        rsp_d[b].cause = page_cause(is_store);
      end else if (!translate || outside) begin
        rsp_d[b].hit = 1'b1;
        rsp_d[b].pa = va[PA_W-1:0];
        rsp_d[b].fault = |va[XLEN-1:BareTopLsb];
        rsp_d[b].cause = access_cause(is_store);
      end else if (hit) begin
        rsp_d[b].hit   = 1'b1;
        rsp_d[b].fault = denied;
        rsp_d[b].cause = page_cause(is_store);
        unique case (hit_entry.size)
          PAGE_1G: rsp_d[b].pa = {hit_entry.ppn[PPN_W-1:2*LevelBits], va[GigaOffsetW-1:0]};
          PAGE_2M: rsp_d[b].pa = {hit_entry.ppn[PPN_W-1:LevelBits], va[MegaOffsetW-1:0]};
          default: rsp_d[b].pa = {hit_entry.ppn, va[PAGE_OFFSET_W-1:0]};
        endcase
      end else begin
        rsp_d[b].miss = 1'b1;
        rsp_d[b].walk_id = walk_id[b];
      end
    end
  end

  // Hand new walks to the leaders in port order, or name a busy walk when
  // every slot is taken. Naming a busy walk is safe because its end is
  // broadcast no earlier than this answer.
  always_comb begin
    walk_count_t rank;
    walk_count_t seen;
    walk_id_t fallback;
    busy_d = busy_q;
    stale_d = stale_q;
    sent_d = sent_q;
    walk_vpn_d = walk_vpn_q;
    walk_asid_d = walk_asid_q;
    shared_d = shared_q;
    named = '0;
    leader_id = '0;

    // Free the slot of a finished walk
    if (ptw_rsp_valid_i) begin
      busy_d[ptw_rsp_i.id]  = 1'b0;
      stale_d[ptw_rsp_i.id] = 1'b0;
      sent_d[ptw_rsp_i.id]  = 1'b0;
    end

    // Mark covered walks stale
    if (sfence_fire) begin
      stale_d = stale_d | (busy_q & fence_covers_walk);
    end

    // With no walk busy, slot zero goes to the first leader
    fallback = '0;
    for (int w = Walks - 1; w >= 0; w--) begin
      if (busy_q[w]) begin
        fallback = walk_id_t'(w);
      end
    end

    rank = '0;
    seen = '0;
    for (int b = 0; b < Ports; b++) begin
      leader_id[b] = fallback;
      if (leads[b]) begin
        seen = '0;
        for (int w = 0; w < Walks; w++) begin
          if (!busy_q[w]) begin
            if (seen == rank) begin
              leader_id[b] = walk_id_t'(w);
              busy_d[w] = 1'b1;
              stale_d[w] = 1'b0;
              sent_d[w] = 1'b0;
              walk_vpn_d[w] = lookup_uop_i[b].va[VpnLsb+VPN_W-1:VpnLsb];
              walk_asid_d[w] = xlate_q.asid;
              shared_d[w] = 1'b0;
            end
            seen = seen + 1'b1;
          end
        end
        if (rank >= seen) begin
          named[fallback] = 1'b1;
        end
        rank = rank + 1'b1;
      end
    end

    shared_d = shared_d | named;

    // Pick the next walk to request
    if (request_valid_q && ptw_req_ready_i) begin
      sent_d[request_id_q] = 1'b1;
    end
  end

  // A stale walk, or one named for another page, must not pass its fault on,
  // because the waiters cannot tell whose fault it is. Its end is broadcast
  // clean, every waiter looks up again and the page owner walks again.
  assign fault_shared = shared_q[ptw_rsp_i.id] || named[ptw_rsp_i.id] || stale_q[ptw_rsp_i.id] ||
      (sfence_fire && fence_covers_walk[ptw_rsp_i.id]);

  // Request walks one at a time, oldest slot index first
  logic [Walks-1:0] pending;
  logic pending_any;
  walk_id_t pending_id;

  assign pending = busy_q & ~sent_q;

  always_comb begin
    pending_any = 1'b0;
    pending_id  = '0;
    for (int w = Walks - 1; w >= 0; w--) begin
      if (pending[w] && !(request_valid_q && request_id_q == walk_id_t'(w))) begin
        pending_any = 1'b1;
        pending_id  = walk_id_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_id_q <= '0;
    end else if (!request_valid_q || ptw_req_ready_i) begin
      request_valid_q <= pending_any;
      request_id_q <= pending_id;
    end
  end

  assign ptw_req_valid_o = request_valid_q;
  assign ptw_req_o.id = request_id_q;
  assign ptw_req_o.vpn = walk_vpn_q[request_id_q];
  assign ptw_req_o.asid = walk_asid_q[request_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      stale_q <= '0;
      sent_q <= '0;
      shared_q <= '0;
      walk_vpn_q <= '0;
      walk_asid_q <= '0;
    end else begin
      busy_q <= busy_d;
      stale_q <= stale_d;
      sent_q <= sent_d;
      shared_q <= shared_d;
      walk_vpn_q <= walk_vpn_d;
      walk_asid_q <= walk_asid_d;
    end
  end

  // Decode the fence
  assign sfence_ready_o = active_q;
  assign sfence_fire = sfence_valid_i && sfence_ready_o;

  for (genvar w = 0; w < Walks; w++) begin : g_fence_walk
    // Compare a walk at 1 GiB because its page size is not known yet
    logic region;
    assign region = walk_vpn_q[w][VPN_W-1:2*LevelBits] ==
        sfence_i.va[VpnLsb+VPN_W-1:VpnLsb+2*LevelBits];
    assign fence_covers_walk[w] = (!sfence_i.by_va || region) &&
        (!sfence_i.by_asid || walk_asid_q[w] == sfence_i.asid);
  end

  for (genvar e = 0; e < Entries; e++) begin : g_fence_entry
    logic address;
    logic space;
    assign address = vpn_matches(
        entry_q[e].vpn, entry_q[e].leaf.size, sfence_i.va[VpnLsb+VPN_W-1:VpnLsb]
    );
    assign space = !entry_q[e].g && entry_q[e].asid == sfence_i.asid;
    assign fence_covers_entry[e] = (!sfence_i.by_va || address) && (!sfence_i.by_asid || space);
  end

  // Install a finished walk unless it faulted or went stale
  assign install = ptw_rsp_valid_i && busy_q[ptw_rsp_i.id] && !ptw_rsp_i.page_fault &&
      !ptw_rsp_i.access_fault && !stale_q[ptw_rsp_i.id] &&
      !(sfence_fire && fence_covers_walk[ptw_rsp_i.id]);

  always_comb begin
    install_entry.vpn = walk_vpn_q[ptw_rsp_i.id];
    install_entry.asid = walk_asid_q[ptw_rsp_i.id];
    install_entry.g = ptw_rsp_i.g;
    install_entry.leaf.size = ptw_rsp_i.page_size;
    install_entry.leaf.ppn = ptw_rsp_i.ppn;
    install_entry.leaf.d = ptw_rsp_i.d;
    install_entry.leaf.a = ptw_rsp_i.a;
    install_entry.leaf.u = ptw_rsp_i.u;
    install_entry.leaf.x = ptw_rsp_i.x;
    install_entry.leaf.w = ptw_rsp_i.w;
    install_entry.leaf.r = ptw_rsp_i.r;
  end

  // Replace a free entry first, otherwise the round-robin pointer
  always_comb begin
    any_free   = 1'b0;
    first_free = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        any_free   = 1'b1;
        first_free = entry_id_t'(e);
      end
    end
  end

  assign victim = any_free ? first_free : replace_q;

  // Drop fenced entries and any entry the new one overlaps. Two walks in one
  // superpage return the same page, so the second would otherwise hit twice.
  always_comb begin
    valid_d = valid_q;
    if (sfence_fire) begin
      valid_d = valid_d & ~fence_covers_entry;
    end
    if (install) begin
      for (int e = 0; e < Entries; e++) begin
        if (entries_overlap(
                entry_q[e].vpn,
                entry_q[e].asid,
                entry_q[e].g,
                entry_q[e].leaf.size,
                install_entry.vpn,
                install_entry.asid,
                install_entry.g,
                install_entry.leaf.size
            )) begin
          valid_d[e] = 1'b0;
        end
      end
      valid_d[victim] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      valid_q   <= '0;
      replace_q <= '0;
    end else begin
      active_q <= 1'b1;
      valid_q  <= valid_d;
      if (install && !any_free) begin
        replace_q <= replace_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[victim] <= install_entry;
    end
  end

  // Register the answers and the walk end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      walk_done_valid_o <= 1'b0;
      walk_done_id_o <= '0;
      walk_done_fault_o <= 1'b0;
      walk_done_access_o <= 1'b0;
    end else begin
      rsp_q <= rsp_d;
      walk_done_valid_o <= ptw_rsp_valid_i;
      walk_done_id_o <= ptw_rsp_i.id;
      walk_done_fault_o <= ptw_rsp_valid_i && ptw_rsp_i.page_fault && !fault_shared;
      walk_done_access_o <= ptw_rsp_valid_i && ptw_rsp_i.access_fault && !fault_shared;
    end
  end

  assign rsp_o = rsp_q;

  // Share the mode with the address unit, which decides agu_fault with it
  assign translate_o = translate;

`ifndef SYNTHESIS
  // At most one entry hits per lookup
  for (genvar b = 0; b < Ports; b++) begin : g_hit_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i[b] |-> $onehot0(
        hit_vector[b]
    ))
    else $error("lookup %0d hits several entries", b);
  end

  // Walk ids are unique per page
  for (genvar w = 0; w < Walks; w++) begin : g_walk_check
    for (genvar v = w + 1; v < Walks; v++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          busy_q[w] && busy_q[v] && !stale_q[w] && !stale_q[v]
          |-> !(walk_vpn_q[w] == walk_vpn_q[v] && walk_asid_q[w] == walk_asid_q[v]))
      else $error("walks %0d and %0d share a page", w, v);
    end
  end

  // No install while stale
  assert property (@(posedge clk_i) disable iff (!rst_ni) install |-> !stale_q[ptw_rsp_i.id])
  else $error("stale walk %0d installed", ptw_rsp_i.id);

  // Walker answers only busy walks
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptw_rsp_valid_i |-> busy_q[ptw_rsp_i.id])
  else $error("walker answered idle walk %0d", ptw_rsp_i.id);

  // Walk request is stable until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_req_valid_o && !ptw_req_ready_i |=> ptw_req_valid_o && $stable(
      ptw_req_o
  ))
  else $error("walk request changed before acceptance");

  // Fence request is stable until accepted, checked from the second cycle after reset
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q && sfence_valid_i && !sfence_ready_o |=> sfence_valid_i && $stable(
      sfence_i
  ))
  else $error("fence request changed before acceptance");
`endif

endmodule
