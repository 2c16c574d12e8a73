// STB1 unit testbench

module csl_stb1_tb;
  import csl_pkg::*;
  import csl_stb1_ref_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int unsigned Entries = Cfg.stb1_entries;
  localparam int unsigned SqDepth = Cfg.stb2_entries;
  localparam int unsigned VaGranuleW = XLEN - 3;
  localparam int unsigned PaGranuleW = PA_W - 3;
  localparam int unsigned RandomCycles = 200000;
  localparam int unsigned Granules = 6;
  localparam int unsigned InFlightMax = 40;

  // Execution state of a store part in the random test
  localparam int unsigned PartWaiting = 0;
  localparam int unsigned PartFailed = 1;
  localparam int unsigned PartDone = 2;
  localparam int unsigned PartAllocated = 3;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // Unit ports
  logic alloc_valid_i;
  logic [VaGranuleW-1:0] alloc_va_i;
  logic [GRANULE_BYTES-1:0] alloc_mask_i;
  logic [GRANULE_BYTES-1:0][7:0] alloc_data_i;
  sq_id_t alloc_sq_id_i;
  logic alloc_upper_i;
  logic translate_ok_i;
  logic [PaGranuleW-1:0] translate_pa_i;
  logic search_valid_i;
  logic [VaGranuleW-1:0] search_va_i;
  logic [PaGranuleW-1:0] load_pa_i;
  csl_fwd_t fwd_o;
  logic [GRANULE_BYTES-1:0][7:0] fwd_data_o;
  logic leave_valid_i;
  sq_id_t leave_sq_id_i;
  logic flush_valid_i;
  sq_id_t flush_sq_id_i;
  logic purge_all_i;

  csl_stb1 #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_va_i    (alloc_va_i),
      .alloc_mask_i  (alloc_mask_i),
      .alloc_data_i  (alloc_data_i),
      .alloc_sq_id_i (alloc_sq_id_i),
      .alloc_upper_i (alloc_upper_i),
      .translate_ok_i(translate_ok_i),
      .translate_pa_i(translate_pa_i),
      .search_valid_i(search_valid_i),
      .search_va_i   (search_va_i),
      .load_pa_i     (load_pa_i),
      .fwd_o         (fwd_o),
      .fwd_data_o    (fwd_data_o),
      .leave_valid_i (leave_valid_i),
      .leave_sq_id_i (leave_sq_id_i),
      .flush_valid_i (flush_valid_i),
      .flush_sq_id_i (flush_sq_id_i),
      .purge_all_i   (purge_all_i)
  );

  csl_stb1_ref model;
  int unsigned seed;
  longint cycle;

  // Search of the previous cycle, resolved in this one
  bit pending;
  search_t pending_search;
  longint unsigned pending_va;

  // Result seen in the last cycle, for directed checks
  byte unsigned seen_mask;
  byte unsigned seen_data[GRANULE_BYTES];
  int unsigned seen_sq[GRANULE_BYTES];

  // Coverage
  int unsigned cover_alloc, cover_full, cover_search, cover_bytes, cover_mixed;
  int unsigned cover_leave, cover_flush, cover_flush_wrap, cover_purge;
  int unsigned cover_pa_reject, cover_untranslated, cover_back_to_back;

  // SQ ids in program order, written from the identifier rule
  function automatic int unsigned sq_next(int unsigned id);
    int unsigned index;
    int unsigned wrap;
    index = id & ((1 << SQ_IDX_W) - 1);
    wrap  = id >> SQ_IDX_W;
    if (index + 1 == SqDepth) return (1 - wrap) << SQ_IDX_W;
    return (wrap << SQ_IDX_W) | (index + 1);
  endfunction

  // Address map: PA granule from a VA granule
  function automatic longint unsigned pa_of(longint unsigned va);
    return (va ^ 64'h0000_2345_6000) & ((64'd1 << PaGranuleW) - 1);
  endfunction

  function automatic inputs_t idle();
    inputs_t in;
    in = '{default: 0};
    return in;
  endfunction

  // Drive one cycle, check the E3 result and update the model
  task automatic run_cycle(inputs_t in);
    @(negedge clk_i);
    if (!model.last_valid) begin
      in.translate_ok = 1'b0;
      in.translate_pa = 0;
    end
    alloc_valid_i = in.alloc;
    alloc_va_i = VaGranuleW'(in.alloc_va);
    alloc_mask_i = in.alloc_mask;
    for (int b = 0; b < GRANULE_BYTES; b++) alloc_data_i[b] = in.alloc_data[b];
    alloc_sq_id_i = sq_id_t'(in.alloc_sq);
    alloc_upper_i = in.alloc && (in.alloc_part == 1);
    translate_ok_i = in.translate_ok;
    translate_pa_i = PaGranuleW'(in.translate_pa);
    search_valid_i = in.search;
    search_va_i = VaGranuleW'(in.search_va);
    load_pa_i = PaGranuleW'(in.load_pa);
    leave_valid_i = in.leave;
    leave_sq_id_i = sq_id_t'(in.leave_sq);
    flush_valid_i = in.flush;
    flush_sq_id_i = sq_id_t'(in.flush_sq);
    purge_all_i = in.purge;
    #1;

    // Compare the E3 bytes of the previous search
    begin
      byte unsigned mask;
      byte unsigned data[GRANULE_BYTES];
      int unsigned sq[GRANULE_BYTES];
      if (pending) begin
        model.resolve(pending_search, in.load_pa, mask, data, sq);
        for (int b = 0; b < GRANULE_BYTES; b++) begin
          if (pending_search.found[b] && !mask[b]) begin
            if (model.records[pending_search.serial[b]].translated) cover_pa_reject++;
            else cover_untranslated++;
          end
        end
      end else begin
        mask = 0;
      end
      if (fwd_o.stb1 !== mask) begin
        $fatal(1, "cycle %0d: STB1 bytes %b, model %b", cycle, fwd_o.stb1, mask);
      end
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (mask[b] && (fwd_data_o[b] !== data[b] || fwd_o.sq_id[b] !== sq_id_t'(sq[b]))) begin
          $fatal(1, "cycle %0d: byte %0d data %h sq %h, model data %h sq %h", cycle, b,
                 fwd_data_o[b], fwd_o.sq_id[b], data[b], sq[b]);
        end
      end
      seen_mask = mask;
      seen_data = data;
      seen_sq   = sq;
      if (mask != 0) begin
        int unsigned sources[int unsigned];
        cover_bytes++;
        for (int b = 0; b < GRANULE_BYTES; b++) if (mask[b]) sources[sq[b]] = 1;
        if (sources.size() > 1) cover_mixed++;
      end
    end

    // Search before the state of this cycle changes
    pending = in.search;
    pending_va = in.search_va;
    if (in.search) begin
      pending_search = model.search(in.search_va);
      cover_search++;
      if (model.last_valid) begin
        for (int b = 0; b < GRANULE_BYTES; b++) begin
          if (pending_search.found[b] && pending_search.serial[b] == model.last_serial)
            cover_back_to_back++;
        end
      end
    end
    if (in.alloc) begin
      cover_alloc++;
      if (model.live.size() == Entries) cover_full++;
    end
    if (in.leave) cover_leave++;
    if (in.flush) begin
      cover_flush++;
      if ((in.flush_sq & ((1 << SQ_IDX_W) - 1)) < 8) cover_flush_wrap++;
    end
    if (in.purge) cover_purge++;
    model.step(in);
    cycle++;
  endtask

  function automatic inputs_t store(longint unsigned va, byte unsigned mask, int unsigned sq,
                                    byte unsigned fill, int unsigned part = 0);
    inputs_t in;
    in = idle();
    in.alloc = 1'b1;
    in.alloc_va = va;
    in.alloc_mask = mask;
    in.alloc_sq = sq;
    in.alloc_part = part;
    for (int b = 0; b < GRANULE_BYTES; b++) in.alloc_data[b] = fill + b;
    return in;
  endfunction

  // A store, then an idle cycle that translates it
  task automatic put(longint unsigned va, byte unsigned mask, int unsigned sq, byte unsigned fill,
                     int unsigned part = 0);
    inputs_t in;
    run_cycle(store(va, mask, sq, fill, part));
    in = idle();
    in.translate_ok = 1'b1;
    in.translate_pa = pa_of(va);
    run_cycle(in);
  endtask

  // A search, then the cycle that shows its bytes
  task automatic look(longint unsigned va, output byte unsigned mask,
                      output int unsigned sq[GRANULE_BYTES]);
    inputs_t in;
    in = idle();
    in.search = 1'b1;
    in.search_va = va;
    run_cycle(in);
    in = idle();
    in.load_pa = pa_of(va);
    run_cycle(in);
    mask = seen_mask;
    sq   = seen_sq;
  endtask

  task automatic expect_entry(string what, longint unsigned va, bit present, int unsigned sq);
    byte unsigned mask;
    int unsigned  found_sq[GRANULE_BYTES];
    look(va, mask, found_sq);
    if (present && (mask == 0 || found_sq[0] != sq)) begin
      $fatal(1, "%s: store sq %h at granule %h is missing", what, sq, va);
    end
    if (!present && mask != 0) begin
      $fatal(1, "%s: granule %h still forwards from sq %h", what, va, found_sq[0]);
    end
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    alloc_valid_i = 1'b0;
    alloc_upper_i = 1'b0;
    search_valid_i = 1'b0;
    leave_valid_i = 1'b0;
    flush_valid_i = 1'b0;
    purge_all_i = 1'b0;
    model.reset();
    pending = 1'b0;
    repeat (2) @(negedge clk_i);
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
  endtask

  // Directed: free entries first, then the least recently allocated
  task automatic test_allocation();
    inputs_t in;
    $display("test allocation: free entries before replacement, oldest replaced when full");
    do_reset();
    for (int i = 0; i < Entries; i++) put(64'h100 + i, 8'hFF, i, 8'(16 * i));

    // Free two entries in the middle
    in = idle();
    in.leave = 1'b1;
    in.leave_sq = 3;
    run_cycle(in);
    in.leave_sq = 7;
    run_cycle(in);

    // Two new stores must take the free entries and keep every other store
    put(64'h200, 8'hFF, 20, 8'hA0);
    put(64'h201, 8'hFF, 21, 8'hB0);
    for (int i = 0; i < Entries; i++) begin
      expect_entry("test allocation", 64'h100 + i, i != 3 && i != 7, i);
    end
    expect_entry("test allocation", 64'h200, 1'b1, 20);
    expect_entry("test allocation", 64'h201, 1'b1, 21);

    // Full: each new store replaces the least recently allocated one
    put(64'h202, 8'hFF, 22, 8'hC0);
    expect_entry("test allocation", 64'h100, 1'b0, 0);
    expect_entry("test allocation", 64'h101, 1'b1, 1);
    put(64'h203, 8'hFF, 23, 8'hD0);
    expect_entry("test allocation", 64'h101, 1'b0, 1);
    expect_entry("test allocation", 64'h102, 1'b1, 2);
    expect_entry("test allocation", 64'h200, 1'b1, 20);

    // A store replayed into a full STB1 becomes the newest again
    put(64'h102, 8'hFF, 2, 8'h20);
    expect_entry("test allocation", 64'h104, 1'b1, 4);
    put(64'h204, 8'hFF, 24, 8'hE0);
    expect_entry("test allocation", 64'h104, 1'b0, 4);
    expect_entry("test allocation", 64'h102, 1'b1, 2);
  endtask

  // Directed: newest allocation per byte, whatever the SQ ids
  task automatic test_newest();
    byte unsigned mask;
    int unsigned sq[GRANULE_BYTES];
    int unsigned expected[GRANULE_BYTES];
    $display("test newest: three overlapping stores allocated out of program order");
    do_reset();
    put(64'h300, 8'h0F, 5, 8'h10);
    put(64'h300, 8'h3C, 3, 8'h20);
    put(64'h300, 8'h81, 9, 8'h30);
    put(64'h301, 8'hFF, 1, 8'h40);
    look(64'h300, mask, sq);
    expected = '{9, 5, 3, 3, 3, 3, 0, 9};
    if (mask != 8'hBF) $fatal(1, "test newest: bytes %b, expected 10111111", mask);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (mask[b] && sq[b] != expected[b]) begin
        $fatal(1, "test newest: byte %0d from sq %0d, expected %0d", b, sq[b], expected[b]);
      end
    end

    // The search and the allocation of the cycle before it meet
    run_cycle(store(64'h302, 8'hFF, 11, 8'h50));
    begin
      inputs_t in;
      in = idle();
      in.translate_ok = 1'b1;
      in.translate_pa = pa_of(64'h302);
      in.search = 1'b1;
      in.search_va = 64'h302;
      run_cycle(in);
      in = idle();
      in.load_pa = pa_of(64'h302);
      run_cycle(in);
      if (seen_mask != 8'hFF || seen_sq[0] != 11) begin
        $fatal(1, "test newest: back-to-back load missed the store");
      end
    end
  endtask

  // Directed: flush purges every entry not older than its id, across the wrap
  task automatic test_flush_wrap();
    int unsigned ids[4];
    inputs_t in;
    $display("test flush wrap: purge younger entries around the wrap point and in a full STB2");
    do_reset();
    ids = '{SqDepth - 2, SqDepth - 1, 1 << SQ_IDX_W, (1 << SQ_IDX_W) | 1};
    foreach (ids[i]) put(64'h400 + i, 8'hFF, ids[i], 8'(i));
    in = idle();
    in.flush = 1'b1;
    in.flush_sq = ids[1];
    run_cycle(in);
    expect_entry("test flush wrap", 64'h400, 1'b1, ids[0]);
    for (int i = 1; i < 4; i++) expect_entry("test flush wrap", 64'h400 + i, 1'b0, ids[i]);

    foreach (ids[i]) if (i > 0) put(64'h400 + i, 8'hFF, ids[i], 8'(i));
    in.flush_sq = ids[3];
    run_cycle(in);
    for (int i = 0; i < 3; i++) expect_entry("test flush wrap", 64'h400 + i, 1'b1, ids[i]);
    expect_entry("test flush wrap", 64'h403, 1'b0, ids[3]);

    // A flush to the id after the newest store removes nothing
    in.flush_sq = sq_next(ids[2]);
    run_cycle(in);
    for (int i = 0; i < 3; i++) expect_entry("test flush wrap", 64'h400 + i, 1'b1, ids[i]);

    // Flush to the tail of a full STB2, which has the head's index and the other wrap bit
    in.flush_sq = ids[0] ^ (1 << SQ_IDX_W);
    run_cycle(in);
    for (int i = 0; i < 3; i++) expect_entry("test flush wrap", 64'h400 + i, 1'b1, ids[i]);
  endtask

  // Directed: leaving STB2, purge of all, failed translation, PA mismatch
  task automatic test_invalidate();
    inputs_t in;
    byte unsigned mask;
    int unsigned sq[GRANULE_BYTES];
    $display("test invalidate: leave, purge all, failed translation, other PA");
    do_reset();

    // The parts of a split store in one bank leave one at a time, lower part first
    put(64'h500, 8'hF0, 30, 8'h10, 0);
    put(64'h501, 8'h0F, 30, 8'h20, 1);
    put(64'h502, 8'hFF, 31, 8'h30);
    in = idle();
    in.leave = 1'b1;
    in.leave_sq = 30;
    run_cycle(in);
    expect_entry("test invalidate", 64'h500, 1'b0, 30);
    expect_entry("test invalidate", 64'h501, 1'b1, 30);
    in.leave_part = 1;
    run_cycle(in);
    expect_entry("test invalidate", 64'h501, 1'b0, 30);
    expect_entry("test invalidate", 64'h502, 1'b1, 31);

    // The same when the upper part allocated first
    put(64'h509, 8'h03, 35, 8'h90, 1);
    put(64'h508, 8'hC0, 35, 8'h80, 0);
    in = idle();
    in.leave = 1'b1;
    in.leave_sq = 35;
    run_cycle(in);
    expect_entry("test invalidate", 64'h508, 1'b0, 35);
    expect_entry("test invalidate", 64'h509, 1'b1, 35);
    in.leave_part = 1;
    run_cycle(in);
    expect_entry("test invalidate", 64'h509, 1'b0, 35);

    // Purge of all entries, also the one allocated in the same cycle
    in = store(64'h503, 8'hFF, 32, 8'h40);
    in.purge = 1'b1;
    run_cycle(in);
    run_cycle(idle());
    expect_entry("test invalidate", 64'h502, 1'b0, 31);
    expect_entry("test invalidate", 64'h503, 1'b0, 32);

    // A store that does not translate leaves no entry
    run_cycle(store(64'h504, 8'hFF, 33, 8'h50));
    run_cycle(idle());
    expect_entry("test invalidate", 64'h504, 1'b0, 33);

    // A load whose PA differs from the entry's takes nothing
    put(64'h505, 8'hFF, 34, 8'h60);
    in = idle();
    in.search = 1'b1;
    in.search_va = 64'h505;
    run_cycle(in);
    in = idle();
    in.load_pa = pa_of(64'h505) ^ 64'h1000;
    run_cycle(in);
    if (seen_mask != 0) $fatal(1, "test invalidate: forwarded across translations");

    // No search, no bytes
    in = idle();
    in.load_pa = pa_of(64'h505);
    run_cycle(in);
    if (fwd_o.stb1 != 0) $fatal(1, "test invalidate: bytes without a search");
    look(64'h505, mask, sq);
    if (mask != 8'hFF) $fatal(1, "test invalidate: entry lost by a search");
  endtask

  // Directed: a part written again replaces its own entry, and the other part of its store stays
  task automatic test_same_part();
    byte unsigned mask;
    int unsigned sq[GRANULE_BYTES];
    $display("test same part: a store part allocated twice holds one entry");
    do_reset();
    put(64'h600, 8'hF0, 40, 8'h10, 0);
    put(64'h601, 8'h0F, 40, 8'h20, 1);
    put(64'h602, 8'hFF, 41, 8'h30);
    put(64'h600, 8'h30, 40, 8'h40, 0);
    look(64'h600, mask, sq);
    if (mask != 8'h30) $fatal(1, "test same part: bytes %b, expected 00110000", mask);
    expect_entry("test same part", 64'h601, 1'b1, 40);
    expect_entry("test same part", 64'h602, 1'b1, 41);
  endtask

  // Random traffic against the model. A store has one part, or two in adjacent granules of one
  // line. A part allocates when it executes and again after a failed translation, and the
  // oldest store leaves part by part once every part has translated.
  task automatic test_random(int unsigned cycles);
    int unsigned in_flight[$];
    longint unsigned va_of[int unsigned];
    int unsigned parts_of[int unsigned];
    int unsigned state_of[int unsigned][2];
    int unsigned next_sq;
    int unsigned leaving_part;
    longint unsigned base;
    bit last_alloc;
    int unsigned last_sq;
    int unsigned last_part;
    $display("test random: %0d cycles", cycles);
    do_reset();
    next_sq = 0;
    leaving_part = 0;
    last_alloc = 1'b0;
    base = {$urandom(), $urandom()} & ((64'd1 << VaGranuleW) - 1) & ~64'hFF;
    for (int unsigned t = 0; t < cycles; t++) begin
      inputs_t in;
      int unsigned pick;
      in = idle();

      // Dispatch stores in program order, some of them split
      if (in_flight.size() < InFlightMax && $urandom_range(99) < 45) begin
        in_flight.push_back(next_sq);
        parts_of[next_sq] = ($urandom_range(99) < 30) ? 2 : 1;
        va_of[next_sq] = base + $urandom_range(Granules - parts_of[next_sq]);
        state_of[next_sq][0] = PartWaiting;
        state_of[next_sq][1] = (parts_of[next_sq] == 2) ? PartWaiting : PartDone;
        next_sq = sq_next(next_sq);
      end

      // One E2 slot: a part that failed translation replays first, then a part executes
      pick = $urandom_range(99);
      if (pick < 40 && in_flight.size() > 0) begin
        int unsigned chosen_sq;
        int unsigned chosen_part;
        bit found;
        found = 1'b0;
        foreach (in_flight[k]) begin
          for (int part = 0; part < 2; part++) begin
            if (!found && state_of[in_flight[k]][part] == PartFailed) begin
              found = 1'b1;
              chosen_sq = in_flight[k];
              chosen_part = part;
            end
          end
        end
        if (!found) begin
          chosen_sq = in_flight[$urandom_range(in_flight.size()-1)];
          chosen_part = $urandom_range(parts_of[chosen_sq] - 1);
          found = state_of[chosen_sq][chosen_part] == PartWaiting && !(leaving_part == 1 &&
                                                                       chosen_sq == in_flight[0]);
        end
        if (found) begin
          in.alloc = 1'b1;
          in.alloc_va = va_of[chosen_sq] + chosen_part;
          in.alloc_mask = ($urandom_range(3) == 0) ? 8'hFF : 8'($urandom_range(1, 255));
          in.alloc_sq = chosen_sq;
          in.alloc_part = chosen_part;
          for (int b = 0; b < GRANULE_BYTES; b++) in.alloc_data[b] = 8'($urandom());
          state_of[chosen_sq][chosen_part] = PartAllocated;
        end
      end
      if (!in.alloc && pick < 85) begin
        in.search = 1'b1;
        in.search_va = base + $urandom_range(Granules - 1);
      end

      // Translation of the part allocated in the previous cycle
      in.translate_ok = $urandom_range(99) < 92;
      in.translate_pa = pa_of(model.last_valid ? model.records[model.last_serial].va : 0);
      if ($urandom_range(99) < 3) in.translate_pa ^= 64'h40;
      if (last_alloc && va_of.exists(last_sq)) begin
        state_of[last_sq][last_part] = (model.last_valid && !in.translate_ok) ? PartFailed :
            PartDone;
      end

      // PA of the load searched in the previous cycle
      if (pending) begin
        in.load_pa = pa_of(pending_va);
        if ($urandom_range(99) < 3) in.load_pa ^= 64'h40;
      end

      // The oldest store leaves part by part once every part has translated
      if (in_flight.size() > 0 && $urandom_range(99) < 20 &&
          state_of[in_flight[0]][0] == PartDone && state_of[in_flight[0]][1] == PartDone &&
          !(in.alloc && in.alloc_sq == in_flight[0])) begin
        in.leave = 1'b1;
        in.leave_sq = in_flight[0];
        in.leave_part = leaving_part;
        if (leaving_part + 1 < parts_of[in_flight[0]]) begin
          leaving_part = 1;
        end else begin
          leaving_part = 0;
          va_of.delete(in_flight.pop_front());
        end
      end

      // Flush of uncommitted stores, never of one that has begun to leave
      if (in_flight.size() > 0 && $urandom_range(999) < 15) begin
        int unsigned keep;
        keep = $urandom_range(in_flight.size() - 1);
        if (leaving_part == 1 && keep == 0) keep = 1;
        if (keep < in_flight.size()) begin
          in.flush = 1'b1;
          in.flush_sq = in_flight[keep];
          next_sq = in_flight[keep];
          while (in_flight.size() > keep) va_of.delete(in_flight.pop_back());
        end
      end else if ($urandom_range(99) < 2) begin
        in.flush = 1'b1;
        in.flush_sq = next_sq;
      end
      if ($urandom_range(9999) < 5) in.purge = 1'b1;

      last_alloc = in.alloc;
      last_sq = in.alloc_sq;
      last_part = in.alloc_part;
      run_cycle(in);
      if (t % 50000 == 0) begin
        $display(
            "  cycle %0d: allocations %0d full %0d searches %0d forwards %0d mixed %0d flushes %0d",
            cycle, cover_alloc, cover_full, cover_search, cover_bytes, cover_mixed, cover_flush);
      end
    end
  endtask

  // Directed: reset in mid-traffic, then a store and a load right after it
  task automatic test_reset();
    byte unsigned mask;
    int unsigned sq[GRANULE_BYTES];
    $display("test reset: entries gone after reset, first cycle usable");
    put(64'h600, 8'hFF, 40, 8'h70);
    do_reset();
    put(64'h601, 8'hFF, 41, 8'h80);
    look(64'h600, mask, sq);
    if (mask != 0) $fatal(1, "test reset: entry survived reset");
    look(64'h601, mask, sq);
    if (mask != 8'hFF) $fatal(1, "test reset: store after reset not found");
  endtask

  // Directed: the lower part of a split store is replaced before the upper part allocates
  task automatic test_replaced_lower();
    inputs_t in;
    $display("test replaced lower part: the upper part stays until its own write-out");
    do_reset();
    put(64'h600, 8'hF0, 50, 8'h10, 0);
    for (int k = 0; k < Entries; k++) begin
      put(64'h610 + k, 8'hFF, 51 + k, 8'h40 + k);
    end
    expect_entry("test replaced lower part", 64'h600, 1'b0, 50);
    put(64'h601, 8'h0F, 50, 8'h20, 1);
    in = idle();
    in.leave = 1'b1;
    in.leave_sq = 50;
    run_cycle(in);
    expect_entry("test replaced lower part", 64'h601, 1'b1, 50);
    in.leave_part = 1;
    run_cycle(in);
    expect_entry("test replaced lower part", 64'h601, 1'b0, 50);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(Entries, SqDepth);
    $display("csl_stb1 unit test, seed %0d", seed);
    cycle   = 0;
    pending = 1'b0;

    test_allocation();
    test_newest();
    test_flush_wrap();
    test_invalidate();
    test_same_part();
    test_replaced_lower();
    test_reset();
    test_random(RandomCycles);

    $display("coverage: allocations %0d into a full STB1 %0d, searches %0d, forwards %0d",
             cover_alloc, cover_full, cover_search, cover_bytes);
    $display("coverage: from two or more stores %0d, back-to-back %0d, leaves %0d", cover_mixed,
             cover_back_to_back, cover_leave);
    $display("coverage: flushes %0d (near the wrap %0d), purges %0d", cover_flush,
             cover_flush_wrap, cover_purge);
    $display("coverage: bytes rejected for another PA %0d, untranslated %0d", cover_pa_reject,
             cover_untranslated);
    if (cover_full == 0 || cover_mixed == 0 || cover_back_to_back == 0 || cover_flush_wrap == 0 ||
        cover_pa_reject == 0 || cover_untranslated == 0 || cover_purge == 0) begin
      $fatal(1, "a cover point was not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
