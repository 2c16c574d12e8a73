// Address unit testbench

module tb_csl_agu;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgDefault;
  localparam int Slices = SLICES;
  localparam int LqDepth = 160;
  localparam int SqDepth = 112;
  localparam int MaxLive = 48;
  localparam int MaxStall = 6;
  localparam int Timeout = 2000;
  // Cycles after its issue by which a pair copy part leaves its slice or queue for its bank
  localparam int CopyWait = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [Slices-1:0] issue_valid;
  logic [Slices-1:0] issue_ready;
  csl_issue_t [Slices-1:0] issue;
  logic [Slices-1:0] slot_allow;
  logic [Slices-1:0] e1_valid;
  csl_uop_t [Slices-1:0] e1_uop;
  logic [Slices-1:0] reroute_valid;
  csl_uop_t [Slices-1:0] reroute_uop;
  logic [Slices-1:0] reroute_pop;
  logic flush_valid;
  csl_flush_t flush;
  logic [Slices-1:0] ev_reroute;
  logic translate = 1'b1;

  // Bank model controls
  logic [Slices-1:0] allow_enable;
  logic [Slices-1:0] pop_enable;
  logic [Slices-1:0] owned_q;

  csl_agu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .issue_valid_i  (issue_valid),
      .issue_ready_o  (issue_ready),
      .issue_i        (issue),
      .slot_allow_i   (slot_allow),
      .e1_valid_o     (e1_valid),
      .e1_uop_o       (e1_uop),
      .reroute_valid_o(reroute_valid),
      .reroute_uop_o  (reroute_uop),
      .reroute_pop_i  (reroute_pop),
      .flush_valid_i  (flush_valid),
      .flush_i        (flush),
      .ev_reroute_o   (ev_reroute),
      .bank_map_i     (MAP_FULL),
      .translate_i    (translate),
      .issue_hold_i   (1'b0),
      .idle_o         ()
  );

  always #5 clk = ~clk;

  // Bank model: a slot promised by slot_allow belongs to the issued µop, any
  // other slot may take the reroute head.
  for (genvar b = 0; b < Slices; b++) begin : g_bank
    assign slot_allow[b]  = allow_enable[b] && !reroute_valid[b];
    assign reroute_pop[b] = reroute_valid[b] && !owned_q[b] && pop_enable[b];
  end

  always @(posedge clk) owned_q <= slot_allow;

  // Reference records
  typedef struct {
    longint seq;
    csl_issue_t issue;
    int slice;
  } op_t;

  typedef struct {
    longint seq;
    int slice;
    int target;
    longint accept;
    int part;
    csl_uop_t uop;
  } part_t;

  op_t pending[Slices][$];
  op_t pair_pending[Slices/2][$];
  logic [Slices-1:0] driving;
  op_t driven[Slices];
  part_t expect_parts[int];
  int live_parts[longint];

  longint cycle = 0;
  longint next_seq = 0;
  lq_id_t next_lq;
  sq_id_t next_sq;
  longint delivered = 0;
  longint rerouted = 0;
  longint accepted = 0;
  longint split_count = 0;
  longint outside_on = 0;
  longint outside_off = 0;
  longint flushes = 0;
  int stall[Slices];
  longint last_accept[Slices];
  int last_slice[Slices];
  longint slice_accept[Slices][Slices];
  logic [Slices-1:0] allow_prev;

  // Phase knobs
  int issue_percent = 60;
  int correct_percent = 50;
  int forced_bank = -1;
  int slice_bank[Slices] = '{default: -1};
  logic [Slices-1:0] slice_off = '0;
  int allow_percent = 85;
  int pop_percent = 70;
  int flush_percent = 0;
  int store_percent = 40;
  int nfs_percent = 10;
  bit generate_on = 1'b1;
  bit aligned_only = 1'b0;
  int page_carry_percent = 0;
  int translate_toggle_percent = 2;
  int page_steps = 0;
  longint backpressure = 0;
  bit check_on = 1'b1;
  int pair_percent = 0;
  longint pairs_both = 0;
  longint pairs_alone = 0;
  int pair_odd_percent = 0;
  int copy_lag = 0;
  longint allow_off_until[Slices] = '{default: 0};
  longint pop_off_until[Slices] = '{default: 0};
  longint copies_sent = 0;
  longint copies_dropped = 0;
  int seed = 1;

  // Window counters of the readiness phases
  longint bank_busy[Slices];
  longint ready_low[Slices];
  longint held[Slices];

  function automatic lq_id_t lq_next(lq_id_t id);
    return (id[LQ_IDX_W-1:0] == LQ_IDX_W'(LqDepth - 1)) ? {~id[LQ_ID_W-1], {LQ_IDX_W{1'b0}}} :
        id + 1'b1;
  endfunction

  function automatic sq_id_t sq_next(sq_id_t id);
    return (id[SQ_IDX_W-1:0] == SQ_IDX_W'(SqDepth - 1)) ? {~id[SQ_ID_W-1], {SQ_IDX_W{1'b0}}} :
        id + 1'b1;
  endfunction

  function automatic int key_of(logic is_store, logic [8:0] id, int part, bit copy = 1'b0);
    return (int'(is_store) << 12) | (int'(copy) << 11) | (int'(id) << 1) | part;
  endfunction

  // Key a part seen at an output of the address unit
  function automatic int key_of_uop(csl_uop_t uop);
    return key_of(
        uop.kind == UOP_STORE,
        uop.kind == UOP_STORE ? 9'(uop.sq_id) : uop.lq_id,
        int'(uop.part),
        uop.pair_copy
    );
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit non_canonical(logic [63:0] va);
    return !((va[63:47] == '0) || (va[63:47] == '1));
  endfunction

  // Expect agu_fault under the mode of the cycle in which the part leaves E1
  function automatic void leave_e1(int key);
    expect_parts[key].uop.agu_fault = non_canonical(expect_parts[key].uop.va) && translate;
    if (non_canonical(expect_parts[key].uop.va)) begin
      if (translate) outside_on++;
      else outside_off++;
    end
  endfunction

  // Bank of an address, or in variant B the bank of its pair on the slice's side
  function automatic int target_of(logic [63:0] va, int slice);
    if (Cfg.variant == VARIANT_B) return int'({va[6], 1'(slice % 2)});
    return int'(va[7:6]);
  endfunction

  // Expected parts of one accepted µop
  function automatic void add_parts(op_t op, longint accept, bit copy = 1'b0);
    logic [63:0] va;
    logic [63:0] next_va;
    logic [2:0] offset;
    int bytes;
    logic [15:0] mask;
    logic [127:0] data;
    bit is_split;
    bit nfs_store;
    part_t part;
    va = op.issue.base + {{52{op.issue.offset[11]}}, op.issue.offset};
    offset = va[2:0];
    bytes = 1 << op.issue.size;
    is_split = (int'(offset) + bytes) > 8;
    mask = 16'((32'(1) << bytes) - 1) << offset;
    data = op.issue.is_store ? (128'(op.issue.store_data) << (8 * offset)) : '0;
    nfs_store = op.issue.is_store && op.issue.nfs;
    next_va = (va & ~64'h7) + 64'd8;
    for (int p = 0; p < (is_split ? 2 : 1); p++) begin
      part.seq = op.seq;
      part.slice = op.slice;
      part.accept = accept;
      part.part = p;
      part.uop = '0;
      part.uop.kind = op.issue.is_store ? UOP_STORE : UOP_LOAD;
      part.uop.size = op.issue.size;
      part.uop.is_unsigned = op.issue.is_unsigned;
      part.uop.lq_id = op.issue.lq_id;
      part.uop.sq_id = op.issue.sq_id;
      part.uop.va = (p == 0) ? va : next_va;
      part.uop.mask = (p == 0) ? mask[7:0] : mask[15:8];
      part.uop.data = (p == 0) ? data[63:0] : data[127:64];
      part.uop.split = is_split;
      part.uop.part = p[0];
      part.uop.skip_stb1 = op.issue.skip_stb1;
      part.uop.nfs = op.issue.nfs;
      part.uop.agu_fault = non_canonical(part.uop.va);
      part.uop.pair_copy = copy;
      part.target = nfs_store ? op.slice : target_of(part.uop.va, op.slice);
      if (part.target != op.slice) rerouted++;
      expect_parts[key_of(op.issue.is_store, op.issue.is_store?9'(op.issue.sq_id) : op.issue.lq_id,
                          p, copy)] = part;
      if (live_parts.exists(op.seq)) live_parts[op.seq]++;
      else live_parts[op.seq] = 1;
    end
    if (is_split) split_count++;
  endfunction

  function automatic void compare(string where, part_t want, csl_uop_t got);
    bit bad;
    bad = got.kind != want.uop.kind || got.size != want.uop.size ||
        got.is_unsigned != want.uop.is_unsigned || got.lq_id != want.uop.lq_id ||
        got.sq_id != want.uop.sq_id || got.va != want.uop.va || got.mask != want.uop.mask ||
        got.split != want.uop.split || got.part != want.uop.part ||
        got.skip_stb1 != want.uop.skip_stb1 || got.nfs != want.uop.nfs ||
        got.agu_fault != want.uop.agu_fault || got.pair_copy != want.uop.pair_copy ||
        (want.uop.kind == UOP_STORE && got.data != want.uop.data);
    if (bad) begin
      $display("cycle %0d %s: seq %0d part %0d", cycle, where, want.seq, want.part);
      $display("  want va %h mask %b data %h split %b fault %b", want.uop.va, want.uop.mask,
               want.uop.data, want.uop.split, want.uop.agu_fault);
      $display("  got  va %h mask %b data %h split %b fault %b", got.va, got.mask, got.data,
               got.split, got.agu_fault);
      $fatal(1, "part content mismatch");
    end
  endfunction

  function automatic void retire(int key, string why);
    longint seq;
    if (!expect_parts.exists(key)) $fatal(1, "cycle %0d: %s of a part not expected", cycle, why);
    seq = expect_parts[key].seq;
    if (expect_parts[key].uop.pair_copy && why != "flush") copies_sent++;
    expect_parts.delete(key);
    live_parts[seq]--;
    if (live_parts[seq] == 0) live_parts.delete(seq);
    delivered++;
  endfunction

  // Discard the pair copy parts that did not reach their bank in time. A part delivered later is
  // then unexpected.
  function automatic void discard_late_copies();
    int keys[$];
    foreach (expect_parts[k]) begin
      if (expect_parts[k].uop.pair_copy && cycle - expect_parts[k].accept >= CopyWait) begin
        keys.push_back(k);
      end
    end
    foreach (keys[i]) retire(keys[i], "flush");
    delivered -= keys.size();
    copies_dropped += keys.size();
  endfunction

  // Build one µop in program order
  function automatic op_t make_op();
    op_t op;
    logic [63:0] va;
    int slice;
    int shape;
    op.seq = next_seq++;
    op.issue = '0;
    op.issue.is_store = ($urandom_range(99) < store_percent);
    op.issue.size = mem_size_e'($urandom_range(3));
    op.issue.is_unsigned = $urandom_range(1);
    op.issue.skip_stb1 = $urandom_range(1);
    op.issue.nfs = op.issue.is_store && ($urandom_range(99) < nfs_percent);
    op.issue.store_data = random64();
    op.issue.offset = $urandom_range(4095);
    if (op.issue.is_store) begin
      op.issue.sq_id = next_sq;
      op.issue.lq_id = next_lq;
      next_sq = sq_next(next_sq);
    end else begin
      op.issue.lq_id = next_lq;
      op.issue.sq_id = next_sq;
      next_lq = lq_next(next_lq);
    end
    slice = aligned_only ? int'(next_seq % Slices) : $urandom_range(Slices - 1);
    while (slice_off[slice]) slice = (slice + 1) % Slices;
    shape = $urandom_range(99);
    va = random64();
    if (shape < 70) va = {{17{va[47]}}, va[46:0]};
    if (shape < 10) va[11:3] = '1;
    else if (shape < 25) va[5:3] = '1;
    if (aligned_only) begin
      op.issue.nfs = 1'b0;
      va[2:0] = va[2:0] & ~3'((1 << op.issue.size) - 1);
    end
    if (forced_bank >= 0) va[7:6] = 2'(forced_bank);
    else if ($urandom_range(99) < correct_percent) begin
      if (Cfg.variant == VARIANT_B) va[6] = 1'(slice / 2);
      else va[7:6] = 2'(slice);
    end
    if (slice_bank[slice] >= 0) va[7:6] = 2'(slice_bank[slice]);

    // Clear or fill the low bytes of the page number, so a part that leaves
    // the base page carries through several bytes of it
    if (page_carry_percent > 0 && $urandom_range(99) < page_carry_percent) begin
      int   bytes;
      logic fill;
      bytes = $urandom_range(6, 1);
      fill  = 1'($urandom_range(1));
      for (int b = 12; b < 12 + 8 * bytes; b++) va[b] = fill;
      if ($urandom_range(1)) va[11:3] = fill ? '0 : '1;
    end
    op.issue.base = va - {{52{op.issue.offset[11]}}, op.issue.offset};
    if (op.issue.base[63:12] != va[63:12]) page_steps++;
    op.issue.pred_bank = 2'(slice);
    op.slice = slice;
    return op;
  endfunction

  // Make a store aligned and forwarding, issued on both ports of the pair of its line
  function automatic void make_pair(ref op_t op);
    logic [63:0] va;
    va = op.issue.base + {{52{op.issue.offset[11]}}, op.issue.offset};
    op.issue.nfs = 1'b0;
    op.issue.pair_issue = 1'b1;
    if ($urandom_range(99) >= pair_odd_percent) va[2:0] = va[2:0] & ~3'((1 << op.issue.size) - 1);
    op.slice = 2 * int'(va[6]);
    if ($urandom_range(99) < pair_odd_percent) op.slice = 2 - op.slice;
    op.issue.pred_bank = 2'(op.slice);
    op.issue.base = va - {{52{op.issue.offset[11]}}, op.issue.offset};
  endfunction

  // Flush a random live point
  function automatic void pick_flush(output logic valid, output csl_flush_t point,
                                     output longint point_seq);
    longint seqs[$];
    valid = 1'b0;
    point = '0;
    point_seq = 0;
    foreach (expect_parts[k]) seqs.push_back(expect_parts[k].seq);
    for (int s = 0; s < Slices; s++) begin
      foreach (pending[s][i]) seqs.push_back(pending[s][i].seq);
    end
    for (int p = 0; p < Slices / 2; p++) begin
      foreach (pair_pending[p][i]) seqs.push_back(pair_pending[p][i].seq);
    end
    if (seqs.size() == 0) return;
    point_seq = seqs[$urandom_range(seqs.size()-1)];
    foreach (expect_parts[k]) begin
      if (expect_parts[k].seq == point_seq) begin
        point.lq_id = expect_parts[k].uop.lq_id;
        point.sq_id = expect_parts[k].uop.sq_id;
        valid = 1'b1;
      end
    end
    for (int s = 0; s < Slices; s++) begin
      foreach (pending[s][i]) begin
        if (pending[s][i].seq == point_seq) begin
          point.lq_id = pending[s][i].issue.lq_id;
          point.sq_id = pending[s][i].issue.sq_id;
          valid = 1'b1;
        end
      end
    end
    for (int p = 0; p < Slices / 2; p++) begin
      foreach (pair_pending[p][i]) begin
        if (pair_pending[p][i].seq == point_seq) begin
          point.lq_id = pair_pending[p][i].issue.lq_id;
          point.sq_id = pair_pending[p][i].issue.sq_id;
          valid = 1'b1;
        end
      end
    end
  endfunction

  longint flush_seq;
  csl_flush_t last_flush;
  int live_count;

  // Cycle model: sample the cycle that ends, then drive the next one
  always @(posedge clk) begin
    bit paired[Slices];
    bit both[Slices];
    int key;
    bit found;
    longint kill_from;
    logic want_flush;
    csl_flush_t flush_point;
    longint flush_point_seq;
    cycle++;

    if (!rst_n) begin
      if (issue_ready != '0 || e1_valid != '0 || reroute_valid != '0) begin
        $fatal(1, "cycle %0d: activity while in reset", cycle);
      end
    end else if (check_on) begin
      kill_from = flush_valid ? flush_seq : 64'h7fffffffffffffff;

      // Accepted issues. The upper half of a store accepted on both ports of its pair in one
      // cycle is a copy, and a half accepted alone is an ordinary store whose partner is withdrawn.
      for (int s = 0; s < Slices; s++) begin
        paired[s] = driving[s] && driven[s].issue.pair_issue && driving[s^1] &&
            (driven[s^1].seq == driven[s].seq);
        both[s] = paired[s] && issue_valid[s^1] && issue_ready[s^1];
      end
      for (int s = 0; s < Slices; s++) begin
        if (issue_valid[s] && slot_allow[s] && !issue_ready[s]) backpressure++;
        if (issue_valid[s] && issue_ready[s]) begin
          if (!driving[s]) $fatal(1, "cycle %0d: accept on idle slice %0d", cycle, s);
          accepted++;
          if (driven[s].seq < kill_from) add_parts(driven[s], cycle, both[s] && (s % 2 == 1));
          driving[s] = 1'b0;
          if (paired[s] && !both[s]) begin
            driving[s^1] = 1'b0;
            pairs_alone++;
          end else if (both[s] && (s % 2 == 1)) begin
            pairs_both++;
            if (copy_lag > 0) allow_off_until[s] = cycle + copy_lag;
          end
        end
      end

      // Parts that left E1 for a reroute queue
      for (int s = 0; s < Slices; s++) begin
        if (ev_reroute[s]) begin
          key = key_of_uop(e1_uop[s]);
          if (expect_parts.exists(key)) leave_e1(key);
        end
      end

      // Parts presented in their own bank
      for (int s = 0; s < Slices; s++) begin
        found = 1'b0;
        foreach (expect_parts[k]) begin
          if (expect_parts[k].slice == s && expect_parts[k].target == s &&
              expect_parts[k].part == 0 && expect_parts[k].accept == cycle - 1) begin
            found = 1'b1;
            if (!e1_valid[s] && expect_parts[k].seq < kill_from) begin
              $fatal(1, "cycle %0d: slice %0d did not present seq %0d", cycle, s,
                     expect_parts[k].seq);
            end
          end
        end
        if (e1_valid[s]) begin
          if (!allow_prev[s]) $fatal(1, "cycle %0d: slice %0d presented without slot", cycle, s);
          key = key_of_uop(e1_uop[s]);
          if (!expect_parts.exists(key)) begin
            $fatal(1, "cycle %0d: slice %0d presented an unexpected part va %h", cycle, s,
                   e1_uop[s].va);
          end
          if (expect_parts[key].target != s || expect_parts[key].slice != s) begin
            $fatal(1, "cycle %0d: slice %0d presented a part for bank %0d from slice %0d", cycle,
                   s, expect_parts[key].target, expect_parts[key].slice);
          end
          if (expect_parts[key].part == 0 && expect_parts[key].accept != cycle - 1) begin
            $fatal(1, "cycle %0d: slice %0d presented a first part late", cycle, s);
          end
          if (expect_parts[key].part == 1 && expect_parts.exists(
                  key - 1
              ) && expect_parts[key-1].target == s) begin
            $fatal(1, "cycle %0d: slice %0d presented a second part first", cycle, s);
          end
          leave_e1(key);
          compare("e1", expect_parts[key], e1_uop[s]);
          retire(key, "e1");
        end
      end

      // Parts taken from the reroute queues
      for (int b = 0; b < Slices; b++) begin
        if (reroute_pop[b]) begin
          key = key_of_uop(reroute_uop[b]);
          if (!expect_parts.exists(key)) begin
            $display("  kind %0d lq %h sq %h part %0d, last flush lq %h sq %h seq %0d",
                     reroute_uop[b].kind, reroute_uop[b].lq_id, reroute_uop[b].sq_id,
                     reroute_uop[b].part, last_flush.lq_id, last_flush.sq_id, flush_seq);
            $fatal(1, "cycle %0d: bank %0d popped an unexpected part va %h", cycle, b,
                   reroute_uop[b].va);
          end
          if (expect_parts[key].target != b) begin
            $fatal(1, "cycle %0d: bank %0d popped a part for bank %0d", cycle, b,
                   expect_parts[key].target);
          end
          if (expect_parts[key].accept > cycle - 2) begin
            $fatal(1, "cycle %0d: bank %0d popped a part before it could be queued", cycle, b);
          end
          if (expect_parts[key].part == 0) begin
            if (expect_parts[key].accept < last_accept[b] ||
                (expect_parts[key].accept == last_accept[b] &&
                 expect_parts[key].slice <= last_slice[b])) begin
              $fatal(1, "cycle %0d: bank %0d reroute order broken", cycle, b);
            end
            last_accept[b] = expect_parts[key].accept;
            last_slice[b]  = expect_parts[key].slice;
          end else if (expect_parts.exists(key - 1) && expect_parts[key-1].target == b) begin
            $fatal(1, "cycle %0d: bank %0d popped a second part before the first", cycle, b);
          end
          if (expect_parts[key].accept < slice_accept[expect_parts[key].slice][b]) begin
            $fatal(1, "cycle %0d: bank %0d order from slice %0d broken", cycle, b,
                   expect_parts[key].slice);
          end
          slice_accept[expect_parts[key].slice][b] = expect_parts[key].accept;
          compare("reroute", expect_parts[key], reroute_uop[b]);
          retire(key, "pop");
        end
      end

      discard_late_copies();

      // Remove flushed work
      if (flush_valid) begin
        int keys[$];
        keys.delete();
        foreach (expect_parts[k]) if (expect_parts[k].seq >= flush_seq) keys.push_back(k);
        foreach (keys[i]) retire(keys[i], "flush");
        delivered -= keys.size();
        for (int p = 0; p < Slices / 2; p++) begin
          for (int i = pair_pending[p].size() - 1; i >= 0; i--) begin
            if (pair_pending[p][i].seq >= flush_seq) pair_pending[p].delete(i);
          end
        end
        for (int s = 0; s < Slices; s++) begin
          for (int i = pending[s].size() - 1; i >= 0; i--) begin
            if (pending[s][i].seq >= flush_seq) pending[s].delete(i);
          end
          if (driving[s] && driven[s].seq >= flush_seq) driving[s] = 1'b0;
        end
      end

      // Count the head wait
      for (int b = 0; b < Slices; b++) begin
        if (reroute_valid[b] && !reroute_pop[b]) stall[b]++;
        else stall[b] = 0;
      end

      // Count bank slots in use, closed ports and offers held back by readiness
      for (int b = 0; b < Slices; b++) begin
        if (e1_valid[b] || reroute_pop[b]) bank_busy[b]++;
        if (!issue_ready[b]) ready_low[b]++;
        if (issue_valid[b] && slot_allow[b] && !issue_ready[b]) held[b]++;
      end
    end

    allow_prev = slot_allow;

    // Generate in program order
    live_count = live_parts.size();
    for (int s = 0; s < Slices; s++) live_count += pending[s].size() + int'(driving[s]);
    for (int p = 0; p < Slices / 2; p++) live_count += pair_pending[p].size();
    for (int n = 0; n < Slices; n++) begin
      if (generate_on && rst_n && live_count < MaxLive && $urandom_range(99) < issue_percent) begin
        op_t op;
        op = make_op();
        if (Cfg.variant == VARIANT_B && op.issue.is_store && $urandom_range(
                99
            ) < pair_percent) begin
          make_pair(op);
          pair_pending[op.slice/2].push_back(op);
        end else begin
          pending[op.slice].push_back(op);
        end
        live_count++;
      end
    end

    // Offer a pair-issued store on both ports of its pair at once
    for (int p = 0; p < Slices / 2; p++) begin
      if (!driving[2*p] && !driving[2*p+1] && pair_pending[p].size() > 0 && $urandom_range(
              99
          ) < issue_percent) begin
        driven[2*p] = pair_pending[p].pop_front();
        driven[2*p+1] = driven[2*p];
        driven[2*p+1].slice = 2 * p + 1;
        driving[2*p] = 1'b1;
        driving[2*p+1] = 1'b1;
      end
    end

    // Drive issue ports
    for (int s = 0; s < Slices; s++) begin
      if (!driving[s] && pending[s].size() > 0 && $urandom_range(99) < issue_percent) begin
        driven[s]  = pending[s].pop_front();
        driving[s] = 1'b1;
      end
      issue_valid[s] <= driving[s];
      issue[s] <= driving[s] ? driven[s].issue : csl_issue_t'(random64());
    end

    // Change the translation mode now and then
    if (translate_toggle_percent > 0 && $urandom_range(99) < translate_toggle_percent) begin
      translate <= !translate;
    end

    // Drive the bank model
    for (int b = 0; b < Slices; b++) begin
      allow_enable[b] <= ($urandom_range(99) < allow_percent) && (cycle >= allow_off_until[b]);
      pop_enable[b] <= (($urandom_range(
          99
      ) < pop_percent) || (stall[b] >= MaxStall)) && (cycle >= pop_off_until[b]);
    end

    // Drive a flush
    want_flush = 1'b0;
    flush_point = '0;
    flush_point_seq = 0;
    if (rst_n && flush_percent > 0 && $urandom_range(999) < flush_percent * 10) begin
      pick_flush(want_flush, flush_point, flush_point_seq);
    end
    flush_valid <= want_flush;
    flush <= want_flush ? flush_point : csl_flush_t'($urandom());
    if (want_flush) begin
      flush_seq  = flush_point_seq;
      last_flush = flush_point;
      flushes++;
      next_lq  = flush_point.lq_id;
      next_sq  = flush_point.sq_id;
      next_seq = next_seq + 1;
    end
  end

  task automatic clear_model();
    expect_parts.delete();
    live_parts.delete();
    for (int p = 0; p < Slices / 2; p++) pair_pending[p].delete();
    for (int s = 0; s < Slices; s++) begin
      pending[s].delete();
      driving[s] = 1'b0;
    end
    for (int b = 0; b < Slices; b++) begin
      last_accept[b] = -1;
      last_slice[b] = -1;
      stall[b] = 0;
      for (int s = 0; s < Slices; s++) slice_accept[s][b] = -1;
    end
  endtask

  task automatic drain(string name);
    int waited;
    int live;
    generate_on = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      live = expect_parts.size();
      for (int s = 0; s < Slices; s++) live += pending[s].size() + int'(driving[s]);
      for (int p = 0; p < Slices / 2; p++) live += pair_pending[p].size();
      if (waited > Timeout) begin
        foreach (expect_parts[k]) begin
          $display("  stuck seq %0d part %0d slice %0d bank %0d accept %0d", expect_parts[k].seq,
                   expect_parts[k].part, expect_parts[k].slice, expect_parts[k].target,
                   expect_parts[k].accept);
        end
        $fatal(1, "%s: %0d parts never delivered", name, live);
      end
    end while (live != 0);
    repeat (4) @(posedge clk);
    if (reroute_valid != '0) $fatal(1, "%s: reroute queue not empty after drain", name);
    generate_on = 1'b1;
    $display(
        "%s: done at cycle %0d, accepted %0d, delivered %0d, rerouted %0d, split %0d, flushes %0d",
        name, cycle, accepted, delivered, rerouted, split_count, flushes);
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_window();
    for (int b = 0; b < Slices; b++) begin
      bank_busy[b] = 0;
      ready_low[b] = 0;
      held[b] = 0;
    end
  endtask

  // Directed split sweep, one µop at a time
  task automatic split_sweep();
    op_t op;
    logic [63:0] va;
    generate_on = 1'b0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int size = 0; size < 4; size++) begin
        for (int where = 0; where < 4; where++) begin
          for (int offset = 0; offset < 8; offset++) begin
            store_percent = kind * 100;
            nfs_percent = 0;
            op = make_op();
            op.issue.size = mem_size_e'(size);
            va = {{17{1'b0}}, 47'h1234_5678_9000};
            va[7:6] = 2'($urandom_range(3));
            if (where == 1) va[5:3] = '1;
            if (where == 2) va[11:3] = '1;
            if (where == 3) va = {17'h0, 47'h7fff_ffff_fff8};
            va[2:0] = 3'(offset);
            op.issue.base = va - {{52{op.issue.offset[11]}}, op.issue.offset};
            op.slice = int'(va[7:6]);
            if (where == 1)
              op.slice = ($urandom_range(1) == 1) ? int'(va[7:6]) : int'(2'(va[7:6] + 2'd1));
            op.issue.pred_bank = 2'(op.slice);
            pending[op.slice].push_back(op);
            run_cycles(8);
          end
        end
      end
    end
    store_percent = 40;
    nfs_percent   = 10;
    drain("split sweep");
  endtask

  // Directed: addresses around the Sv48 range with translation off and then on, one µop at a
  // time. With translation off only the DTLB judges bits 63 to 56, so agu_fault stays low.
  task automatic canonical_modes();
    logic [63:0] addresses[6] = '{
        64'h0000_8000_0012_3470,
        64'h0000_7fff_ffff_fffc,
        64'h00ff_ffff_ffff_fff8,
        64'hffff_7fff_ffff_fff0,
        64'h0100_0000_0000_0008,
        64'h0000_4000_0000_0010
    };
    longint before_on;
    longint before_off;
    op_t op;
    generate_on = 1'b0;
    translate_toggle_percent = 0;
    before_on = outside_on;
    before_off = outside_off;
    for (int mode = 0; mode < 2; mode++) begin
      translate <= 1'(mode);
      run_cycles(4);
      foreach (addresses[i]) begin
        for (int kind = 0; kind < 2; kind++) begin
          store_percent = kind * 100;
          nfs_percent = 0;
          op = make_op();
          op.issue.size = SIZE_D;
          op.issue.base = addresses[i] - {{52{op.issue.offset[11]}}, op.issue.offset};
          op.slice = int'(addresses[i][7:6]);
          op.issue.pred_bank = 2'(op.slice);
          pending[op.slice].push_back(op);
          run_cycles(8);
        end
      end
      drain(mode ? "translation on around Sv48" : "translation off around Sv48");
    end
    if (outside_on - before_on < 8 || outside_off - before_off < 8) begin
      $fatal(1, "the directed addresses around Sv48 left E1 %0d times with translation on, %0d off",
             outside_on - before_on, outside_off - before_off);
    end
    store_percent = 40;
    nfs_percent = 10;
    translate_toggle_percent = 2;
  endtask

  // Directed pair copies of a split store. The upper bank withholds its slot after the issue
  // for less or more than CopyWait cycles, the pair is offered on the other pair's ports with
  // the queue of the upper bank popping in time or too late, and the second part lies in the
  // other pair.
  task automatic copy_cases();
    localparam int Shapes = 5;
    localparam int WantSent[Shapes] = '{2, 1, 2, 0, 2};
    localparam int WantDropped[Shapes] = '{0, 1, 0, 2, 0};
    op_t op;
    logic [63:0] va;
    longint sent_before;
    longint dropped_before;
    allow_percent = 100;
    pop_percent   = 100;
    store_percent = 100;
    nfs_percent   = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      generate_on = 1'b0;
      op = make_op();
      va = 64'h0000_2bad_cafe_0000;
      va[6:0] = (shape == 4) ? 7'h3d : 7'h25;
      op.issue.size = SIZE_W;
      op.issue.nfs = 1'b0;
      op.issue.pair_issue = 1'b1;
      op.issue.base = va - {{52{op.issue.offset[11]}}, op.issue.offset};
      op.slice = (shape == 2 || shape == 3) ? 2 : 0;
      op.issue.pred_bank = 2'(op.slice);
      copy_lag = (shape == 0) ? CopyWait - 12 : (shape == 1) ? CopyWait + 8 : 0;
      if (shape == 3) pop_off_until[1] = cycle + CopyWait + 8;
      sent_before = copies_sent;
      dropped_before = copies_dropped;
      pair_pending[op.slice/2].push_back(op);
      run_cycles(CopyWait + 16);
      copy_lag = 0;
      drain($sformatf("pair copy case %0d", shape));
      $display("pair copy case %0d: %0d copy parts sent, %0d discarded", shape,
               copies_sent - sent_before, copies_dropped - dropped_before);
      if (copies_sent - sent_before != WantSent[shape] ||
          copies_dropped - dropped_before != WantDropped[shape]) begin
        $fatal(1, "pair copy case %0d: want %0d sent and %0d discarded", shape, WantSent[shape],
               WantDropped[shape]);
      end
    end
    allow_percent = 85;
    pop_percent   = 70;
    store_percent = 40;
    nfs_percent   = 10;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("agu testbench, seed %0d", seed);
    next_lq = '0;
    next_sq = '0;
    issue_valid = '0;
    issue = '0;
    flush_valid = 1'b0;
    flush = '0;
    allow_enable = '0;
    pop_enable = '0;
    clear_model();
    allow_prev  = '0;
    generate_on = 1'b0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Splits of every size and offset, in a line, across lines and pages
    split_sweep();

    // The canonical check follows the translation mode
    canonical_modes();

    // Bank check against a plain add
    issue_percent = 70;
    correct_percent = 60;
    generate_on = 1'b1;
    run_cycles(6000);
    drain("random bank check");

    // Four accesses a cycle on a conflict-free stream
    begin
      longint start_accepted;
      longint start_cycle;
      correct_percent = 100;
      aligned_only = 1'b1;
      allow_percent = 100;
      issue_percent = 100;
      run_cycles(50);
      start_accepted = accepted;
      start_cycle = cycle;
      run_cycles(2000);
      $display("conflict-free stream: %0d accepted in %0d cycles", accepted - start_accepted,
               cycle - start_cycle);
      if (accepted - start_accepted != (cycle - start_cycle) * Slices) begin
        $fatal(1, "conflict-free stream below four a cycle");
      end
      drain("conflict-free stream");
      aligned_only  = 1'b0;
      allow_percent = 85;
    end

    // All four slices rerouting to one bank under backpressure
    backpressure  = 0;
    forced_bank   = 2;
    issue_percent = 100;
    pop_percent   = 30;
    store_percent = 50;
    run_cycles(3000);
    drain("four slices to bank 2");
    forced_bank   = 0;
    pop_percent   = 5;
    allow_percent = 100;
    run_cycles(3000);
    drain("four slices to bank 0, slow pops");
    if (backpressure == 0) $fatal(1, "reroute queues never held back issue");
    $display("reroute backpressure held issue for %0d slice cycles", backpressure);

    // Three ports at full rate into the queue of bank 2, which pops in every free slot. Readiness
    // sees each pop a cycle late, and the queue must still never run dry, so in variant A bank 2
    // takes a µop in every cycle. Port 2 stays idle, so that its bank slot goes to the queue
    // alone. In variant B the same stream goes to both banks of pair 0.
    begin
      longint start_cycle;
      longint window;
      forced_bank   = 2;
      slice_off     = 4'b0100;
      aligned_only  = 1'b1;
      issue_percent = 100;
      pop_percent   = 100;
      allow_percent = 100;
      run_cycles(50);
      clear_window();
      start_cycle = cycle;
      run_cycles(1000);
      window = cycle - start_cycle;
      $display("full rate into one queue: bank slots used %0d %0d %0d %0d of %0d cycles",
               bank_busy[0], bank_busy[1], bank_busy[2], bank_busy[3], window);
      if (Cfg.variant == VARIANT_A && bank_busy[2] != window) begin
        $fatal(1, "bank 2 idle in %0d cycles of full-rate reroute", window - bank_busy[2]);
      end
      drain("full rate into one queue");
      slice_off = '0;
      aligned_only = 1'b0;
    end

    // In variant B a reroute keeps the low bit of its port, so slice 0 reaches only the queue of
    // bank 2. With that queue full and popping slowly, slices 1 and 3, whose queues stay empty,
    // must stay ready in every cycle.
    if (Cfg.variant == VARIANT_B) begin
      longint start_cycle;
      longint window;
      forced_bank = -1;
      slice_bank = '{3, 0, 1, 1};
      aligned_only = 1'b1;
      issue_percent = 100;
      pop_percent = 10;
      allow_percent = 100;
      run_cycles(50);
      clear_window();
      start_cycle = cycle;
      run_cycles(1000);
      window = cycle - start_cycle;
      $display(
          "one queue of pair 1 full: slice 0 held %0d cycles, ports 1 and 3 closed %0d and %0d",
          held[0], ready_low[1], ready_low[3]);
      if (held[0] == 0) $fatal(1, "the queue of bank 2 never held back slice 0");
      if (ready_low[1] != 0 || ready_low[3] != 0) begin
        $fatal(1, "a full queue of bank 2 closed a port that cannot reach it");
      end
      drain("one queue of pair 1 full");
      slice_bank   = '{default: -1};
      aligned_only = 1'b0;
    end

    forced_bank = -1;
    pop_percent = 70;
    allow_percent = 85;

    // Flushes in traffic
    flush_percent = 5;
    correct_percent = 40;
    run_cycles(8000);
    flush_percent = 0;
    drain("flush");

    // Reset in mid-traffic, then issue in the first cycle after reset
    flush_percent = 2;
    run_cycles(500);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_model();
    run_cycles(3);
    begin
      op_t op;
      op = make_op();
      pending[op.slice].push_back(op);
    end
    rst_n <= 1'b1;
    run_cycles(2000);
    flush_percent = 0;
    drain("reset in traffic");

    // Stores issued on both ports of a pair, in variant B, some split or on the other pair's ports
    if (Cfg.variant == VARIANT_B) begin
      copy_cases();
      pair_percent = 40;
      pair_odd_percent = 25;
      store_percent = 60;
      flush_percent = 2;
      run_cycles(6000);
      flush_percent = 0;
      drain("pair-issued stores");
      $display("pair-issued stores: %0d taken on both ports, %0d on one port alone", pairs_both,
               pairs_alone);
      $display("pair copies: %0d parts sent, %0d discarded late", copies_sent, copies_dropped);
      if (pairs_both == 0 || pairs_alone == 0) $fatal(1, "pair issue was not exercised both ways");
      pair_percent = 0;
      pair_odd_percent = 0;
      store_percent = 40;
    end

    // Mixed random traffic
    flush_percent = 3;
    nfs_percent = 30;
    correct_percent = 75;
    run_cycles(10000);
    flush_percent = 0;
    drain("mixed random");

    // Page steps that carry through several bytes of the page number
    page_carry_percent = 100;
    page_steps = 0;
    run_cycles(4000);
    drain("page carry");
    $display("page carry: %0d first parts left the base page", page_steps);
    if (page_steps == 0) $fatal(1, "no page step was made");
    page_carry_percent = 0;

    if (accepted == 0 || delivered == 0 || rerouted == 0 || split_count == 0 || flushes == 0 ||
        outside_on == 0 || outside_off == 0) begin
      $fatal(1, "a test phase exercised nothing");
    end
    $display("parts outside the Sv48 range: %0d with translation on, %0d off", outside_on,
             outside_off);
    $display("TEST PASSED agu seed %0d: %0d accepted, %0d parts delivered", seed, accepted,
             delivered);
    $finish;
  end

endmodule
