// Bank write buffer

module csl_dbank_wb
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Bank = 0,
    localparam int unsigned Entries = Cfg.wb_entries,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned GranuleIdxW = LINE_OFFSET_W - 3,
    localparam int unsigned CreditW = $clog2(Entries + 1)
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input csl_bank_map_e bank_map_i,
    input logic drop_i,
    input logic enable_i,

    // Committed stores
    input  logic                            store_valid_i,
    input  csl_store_commit_t               store_i,
    output logic                            store_ready_o,
    output logic              [CreditW-1:0] credit_o,

    // READ sent for a line, and fill written or dropped for its error
    input logic                read_sent_valid_i,
    input line_t               read_sent_line_i,
    input logic  [ALIAS_W-1:0] read_sent_alias_i,
    input logic                fill_write_i,
    input line_t               fill_line_i,

    // Update jobs
    input  logic [Entries-1:0] busy_i,
    input  logic               job_grant_i,
    output logic               job_valid_o,
    output logic [   IdxW-1:0] job_idx_o,
    output logic               job_look_o,
    output logic [  SET_W-1:0] job_set_o,
    output logic [  TAG_W-1:0] job_tag_o,
    output logic               forced_o,

    // Read-modify-write, in its write slot
    input  logic                       rmw_valid_i,
    input  logic [      IdxW-1:0]      rmw_idx_i,
    input  logic                       rmw_hit_i,
    output logic                       rmw_ok_o,
    output logic [LINE_BYTES-1:0]      rmw_mask_o,
    output logic [LINE_BYTES-1:0][7:0] rmw_data_o,

    // Lookup of another alias set, in its compare cycle
    input  logic            look_valid_i,
    input  logic [IdxW-1:0] look_idx_i,
    input  logic            look_hit_i,
    output logic            look_ok_o,

    // Load lookup by physical line
    input  line_t                          lookup_line_i,
    input  logic  [      ALIAS_W-1:0]      lookup_alias_i,
    input  logic  [  GranuleIdxW-1:0]      lookup_granule_i,
    output logic  [GRANULE_BYTES-1:0]      lookup_mask_o,
    output logic  [GRANULE_BYTES-1:0][7:0] lookup_data_o,
    output logic                           lookup_stale_o
);

  localparam int unsigned ReadSlots = Cfg.mshr_entries;
  localparam int unsigned CountW = $clog2(Entries + 1);

  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_BYTES-1:0][7:0] line_data_t;

  // Lines whose fills this bank writes, none for a bank outside the map
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic owns_line(line_t line, csl_bank_map_e map);
    logic [SLICE_W-1:0] home;
    logic [SLICE_W-1:0] own;
    home = line_home_bank(Cfg, map, line);
    own  = SLICE_W'(Bank);
    return (Cfg.variant == VARIANT_B) ? (home[1] == own[1]) && (pairs_replicated(
        Cfg, map
    ) || !own[0]) : (home == own);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Aliases of the map in force
  int unsigned map_count;
  logic [ALIAS_W-1:0] last_phase;

  assign map_count  = map_banks(Cfg, bank_map_i);
  assign last_phase = (map_count == 4) ? ALIAS_W'(3) : ALIAS_W'(1);

  // Entries
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] wait_q;
  logic [Entries-1:0] wait_d;
  logic [Entries-1:0][ALIAS_W-1:0] phase_q;
  logic [Entries-1:0][ALIAS_W-1:0] phase_d;
  logic [Entries-1:0] purge_q;
  logic [Entries-1:0] purge_d;
  logic [Entries-1:0][ALIAS_W-1:0] purge_alias_q;
  logic [Entries-1:0][ALIAS_W-1:0] purge_alias_d;
  logic [Entries-1:0][ALIAS_W-1:0] purge_phase_q;
  logic [Entries-1:0][ALIAS_W-1:0] purge_phase_d;
  logic [Entries-1:0] stale_q;
  logic [Entries-1:0] stale_d;
  line_t [Entries-1:0] line_q;
  line_t [Entries-1:0] line_d;
  logic [Entries-1:0][ALIAS_W-1:0] alias_q;
  logic [Entries-1:0][ALIAS_W-1:0] alias_d;
  line_mask_t [Entries-1:0] mask_q;
  line_mask_t [Entries-1:0] mask_d;
  line_data_t [Entries-1:0] data_q;
  line_data_t [Entries-1:0] data_d;
  logic [IdxW-1:0] next_q;

  // Lines with a READ outstanding
  logic [ReadSlots-1:0] read_valid_q;
  logic [ReadSlots-1:0] read_valid_d;
  line_t [ReadSlots-1:0] read_line_q;
  line_t [ReadSlots-1:0] read_line_d;

  // Incoming store
  line_t store_line;
  line_mask_t store_mask;
  line_data_t store_data;
  logic store_fire;
  logic [Entries-1:0] store_match;
  logic [Entries-1:0] free;
  logic [Entries-1:0] free_pick;
  logic [IdxW-1:0] free_idx;
  logic [Entries-1:0] store_write;
  logic store_alloc;
  logic sent_own;
  logic store_sent;
  logic store_waits;
  logic read_pending;
  logic read_known;
  logic [Entries-1:0] retire_rmw;
  logic [Entries-1:0] retire_look;
  logic [Entries-1:0] retire_purge;
  logic [Entries-1:0] store_sets;
  logic [Entries-1:0] valid_kept;
  logic [CountW-1:0] occupancy;
  logic [Entries-1:0] candidate;

  // Decode the store into line mask and data
  assign store_line = store_i.pa[PA_W-1:LINE_OFFSET_W];
  always_comb begin
    store_mask = '0;
    store_data = '0;
    for (int unsigned g = 0; g < LINE_BYTES / GRANULE_BYTES; g++) begin
      for (int unsigned b = 0; b < GRANULE_BYTES; b++) begin
        if (store_i.pa[LINE_OFFSET_W-1:3] == GranuleIdxW'(g)) begin
          store_mask[g*GRANULE_BYTES+b] = store_i.mask[b];
          store_data[g*GRANULE_BYTES+b] = store_i.data[b];
        end
      end
    end
  end

  // Match the store against entries and find a free one
  always_comb begin
    free_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      store_match[i] = valid_q[i] && (line_q[i] == store_line);
      free[i] = !valid_q[i] && !busy_i[i];
      if (free[i]) begin
        free_idx = IdxW'(i);
      end
    end
  end

  // Decode the free entry from state alone
  always_comb begin
    free_pick = '0;
    free_pick[free_idx] = |free;
  end

  // Store acceptance, by entry rather than by index
  assign store_ready_o = enable_i && ((|store_match) || (|free));
  assign store_fire = store_valid_i && store_ready_o;
  assign store_write = (store_valid_i && enable_i) ? store_match : '0;
  assign store_alloc = store_valid_i && enable_i && !(|store_match) && (|free);

  // Decide whether a new entry waits for the fill of its line
  assign sent_own = read_sent_valid_i && owns_line(read_sent_line_i, bank_map_i);
  assign store_sent = sent_own && (read_sent_line_i == store_line);
  always_comb begin
    read_pending = 1'b0;
    for (int unsigned r = 0; r < ReadSlots; r++) begin
      if (read_valid_q[r] && (read_line_q[r] == store_line)) begin
        read_pending = 1'b1;
      end
    end
  end
  assign store_waits = store_sent ||
      (read_pending && !(fill_write_i && (fill_line_i == store_line)));

  // Track READs outstanding for lines of this bank
  always_comb begin
    logic placed;
    read_valid_d = read_valid_q;
    read_line_d = read_line_q;
    read_known = 1'b0;
    placed = 1'b0;
    for (int unsigned r = 0; r < ReadSlots; r++) begin
      if (fill_write_i && read_valid_q[r] && (read_line_q[r] == fill_line_i)) begin
        read_valid_d[r] = 1'b0;
      end
      if (read_valid_q[r] && (read_line_q[r] == read_sent_line_i)) begin
        read_known = 1'b1;
      end
    end
    for (int unsigned r = 0; r < ReadSlots; r++) begin
      if (!placed && !read_valid_q[r]) begin
        read_line_d[r] = read_sent_line_i;
        if (sent_own && !read_known) begin
          read_valid_d[r] = 1'b1;
        end
        placed = 1'b1;
      end
    end
  end

  // Entries whose bytes the READ of this cycle drops
  logic [Entries-1:0] sent_hit;

  for (genvar i = 0; i < Entries; i++) begin : g_sent_hit
    assign sent_hit[i] = sent_own && valid_q[i] && (line_q[i] == read_sent_line_i);
  end

  // Pick the next update job round robin, alias purges first, once from the
  // entries left after the pointer and once as if the offered job were taken
  // in this cycle, so that the grant only selects between the two.
  typedef struct packed {
    logic             valid;
    logic [IdxW-1:0]  idx;
    logic             look;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
  } job_t;

  function automatic logic [IdxW-1:0] round_robin(logic [Entries-1:0] pool, logic [IdxW-1:0] start);
    logic upper_found;
    logic [IdxW-1:0] lowest;
    logic [IdxW-1:0] upper;
    upper_found = 1'b0;
    lowest = '0;
    upper = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (pool[i]) begin
        lowest = IdxW'(i);
        if (IdxW'(i) >= start) begin
          upper = IdxW'(i);
          upper_found = 1'b1;
        end
      end
    end
    return upper_found ? upper : lowest;
  endfunction

  job_t job_q;
  job_t job_kept;
  job_t job_after;
  logic [IdxW-1:0] after_start;
  logic [1:0][Entries-1:0] pools;
  logic [1:0][IdxW-1:0] starts;
  job_t [1:0] jobs;

  assign candidate = valid_q & (~wait_q | purge_q) & ~busy_i & ~stale_q;
  assign after_start = (job_q.idx == IdxW'(Entries - 1)) ? '0 : job_q.idx + IdxW'(1);
  assign pools[0] = candidate;
  assign starts[0] = next_q;
  assign pools[1] = candidate & ~(Entries'(1) << job_q.idx);
  assign starts[1] = after_start;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [Entries-1:0] purges;
      logic purge;
      purges = pools[k] & purge_q;
      jobs[k].idx = round_robin((|purges) ? purges : pools[k], starts[k]);
      purge = purge_q[jobs[k].idx];
      jobs[k].look = purge || (phase_q[jobs[k].idx] != '0);
      jobs[k].set = purge ? set_of_line(
          line_q[jobs[k].idx], purge_alias_q[jobs[k].idx] ^ purge_phase_q[jobs[k].idx], map_count) :
          set_of_line(line_q[jobs[k].idx], alias_q[jobs[k].idx] ^ phase_q[jobs[k].idx], map_count);
      jobs[k].tag = line_q[jobs[k].idx][LINE_W-1:PAGE_OFFSET_W-LINE_OFFSET_W];
      // A READ that drops the entry's bytes in this cycle turns it into a purge
      jobs[k].valid = (|pools[k]) && !sent_hit[jobs[k].idx];
    end
  end

  assign job_kept  = jobs[0];
  assign job_after = jobs[1];

  // Offer the job from registers, so that the busy decode and the pick stay off the grant. Both
  // picks are registered and the registered grant chooses one, which keeps the late grant off
  // the wide job registers. A job granted in the same cycle as a READ of its line is marked
  // stale below, and its write and lookup then do nothing.
  job_t kept_q;
  job_t after_q;
  logic granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      after_q <= '0;
      granted_q <= 1'b0;
    end else if (drop_i) begin
      kept_q <= '0;
      after_q <= '0;
      granted_q <= 1'b0;
    end else begin
      kept_q <= job_kept;
      after_q <= job_after;
      granted_q <= job_grant_i;
    end
  end

  assign job_q = granted_q ? after_q : kept_q;

  assign job_valid_o = job_q.valid;
  assign job_idx_o = job_q.idx;
  assign job_look_o = job_q.look;
  assign job_set_o = job_q.set;
  assign job_tag_o = job_q.tag;

  // Force updates at the configured occupancy
  always_comb begin
    occupancy = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      occupancy = occupancy + CountW'(valid_q[i]);
    end
  end
  assign forced_o = (occupancy >= CountW'(Cfg.wb_force_level)) || (|(valid_q & purge_q));

  // Expose the entry being written or looked up
  assign rmw_ok_o   = valid_q[rmw_idx_i] && !wait_q[rmw_idx_i] && !purge_q[rmw_idx_i] &&
      !stale_q[rmw_idx_i];
  assign rmw_mask_o = mask_q[rmw_idx_i];
  assign rmw_data_o = data_q[rmw_idx_i];
  assign look_ok_o  = valid_q[look_idx_i] && (!wait_q[look_idx_i] || purge_q[look_idx_i]) &&
      !stale_q[look_idx_i];

  // Merge the bytes of the matching entry for a load, and flag a copy that a purge will remove
  always_comb begin
    lookup_mask_o  = '0;
    lookup_data_o  = '0;
    lookup_stale_o = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (valid_q[i] && purge_q[i] && (line_q[i] == lookup_line_i) &&
          (purge_alias_q[i] != lookup_alias_i)) begin
        lookup_stale_o = 1'b1;
      end
      if (valid_q[i] && (line_q[i] == lookup_line_i)) begin
        for (int unsigned b = 0; b < GRANULE_BYTES; b++) begin
          lookup_mask_o[b] = lookup_mask_o[b] | mask_q[i][{lookup_granule_i, 3'(b)}];
          lookup_data_o[b] = lookup_data_o[b] | data_q[i][{lookup_granule_i, 3'(b)}];
        end
      end
    end
  end

  // Update entries: job results, drops, fill release, then the store
  always_comb begin
    valid_d = valid_q;
    wait_d = wait_q;
    phase_d = phase_q;
    purge_d = purge_q;
    purge_alias_d = purge_alias_q;
    purge_phase_d = purge_phase_q;
    line_d = line_q;
    alias_d = alias_q;
    mask_d = mask_q;
    data_d = data_q;
    retire_rmw = '0;
    retire_look = '0;
    retire_purge = '0;

    // Retire after the line write, or move on to the other aliases. No load reads the array in
    // the read or write slot, so every load that read the old line still finds the entry in E3.
    if (rmw_valid_i && rmw_ok_o) begin
      if (rmw_hit_i) begin
        valid_d[rmw_idx_i] = 1'b0;
        retire_rmw[rmw_idx_i] = 1'b1;
      end else begin
        phase_d[rmw_idx_i] = ALIAS_W'(1);
      end
    end

    // End a purge at the copy or after the last alias, and retire an entry left without bytes
    if (look_valid_i && look_ok_o && purge_q[look_idx_i]) begin
      if (look_hit_i || (purge_phase_q[look_idx_i] == last_phase)) begin
        purge_d[look_idx_i] = 1'b0;
        if (mask_q[look_idx_i] == '0) begin
          valid_d[look_idx_i] = 1'b0;
          retire_purge[look_idx_i] = 1'b1;
        end
      end else begin
        purge_phase_d[look_idx_i] = purge_phase_q[look_idx_i] + ALIAS_W'(1);
      end
    end

    // Retire when a copy was invalidated or every alias was searched
    if (look_valid_i && look_ok_o && !purge_q[look_idx_i]) begin
      if (look_hit_i || (phase_q[look_idx_i] == last_phase)) begin
        valid_d[look_idx_i] = 1'b0;
        retire_look[look_idx_i] = 1'b1;
      end else begin
        phase_d[look_idx_i] = phase_q[look_idx_i] + ALIAS_W'(1);
      end
    end

    for (int unsigned i = 0; i < Entries; i++) begin
      stale_d[i] = stale_q[i] && busy_i[i];

      // Drop the bytes that the READ already carries to the L2. The entry stays, without bytes,
      // to invalidate a copy under another alias, which the dropped bytes can no longer update.
      // A job of the entry already under way is ignored.
      if (sent_hit[i]) begin
        valid_d[i] = 1'b1;
        wait_d[i] = 1'b1;
        phase_d[i] = '0;
        mask_d[i] = '0;
        purge_d[i] = 1'b1;
        purge_alias_d[i] = read_sent_alias_i;
        purge_phase_d[i] = ALIAS_W'(1);
        stale_d[i] = busy_i[i] || (job_grant_i && (job_idx_o == IdxW'(i)));
      end

      // Release entries held for the fill just written
      if (fill_write_i && wait_q[i] && (line_q[i] == fill_line_i)) begin
        wait_d[i] = 1'b0;
      end
    end

    valid_kept = valid_d;

    // Store into the entry of its line
    for (int unsigned i = 0; i < Entries; i++) begin
      if (store_write[i]) begin
        if (store_sent) begin
          // Reuse the dropped entry for a store that must wait for the fill
          valid_d[i] = 1'b1;
          wait_d[i]  = 1'b1;
          phase_d[i] = '0;
          alias_d[i] = store_i.alias_bits;
          mask_d[i]  = store_mask;
          data_d[i]  = store_data;
        end else if (retire_rmw[i]) begin
          // Keep only the new bytes, the rest is in the array now
          valid_d[i] = 1'b1;
          mask_d[i]  = store_mask;
          data_d[i]  = store_data;
        end else if (retire_purge[i]) begin
          // Keep the entry for the new bytes, because a fill can cache the line again
          valid_d[i] = 1'b1;
          alias_d[i] = store_i.alias_bits;
          mask_d[i]  = store_mask;
          data_d[i]  = store_data;
        end else if (!retire_look[i]) begin
          // Coalesce, unless the last lookup just found no copy left to update
          if (mask_q[i] == '0) begin
            alias_d[i] = store_i.alias_bits;
          end
          mask_d[i] = mask_q[i] | store_mask;
          for (int unsigned b = 0; b < LINE_BYTES; b++) begin
            if (store_mask[b]) begin
              data_d[i][b] = store_data[b];
            end
          end
        end
      end
    end

    // Load the free entry every cycle. Its contents count only once the store
    // allocates it, and writing it unconditionally keeps the store's line
    // compare off the path into these wide registers.
    for (int unsigned i = 0; i < Entries; i++) begin
      if (free_pick[i]) begin
        wait_d[i]  = store_waits;
        line_d[i]  = store_line;
        alias_d[i] = store_i.alias_bits;
        mask_d[i]  = store_mask;
        data_d[i]  = store_data;
      end
    end

    // Allocate the free entry
    if (store_alloc) begin
      valid_d[free_idx] = 1'b1;
      phase_d[free_idx] = '0;
      purge_d[free_idx] = 1'b0;
    end
  end

  // Entries that the store makes valid, at most one
  for (genvar i = 0; i < Entries; i++) begin : g_sets
    assign store_sets[i] = (store_write[i] && (store_sent || retire_rmw[i] || retire_purge[i])) ||
        (free_pick[i] && store_alloc);
  end

  // Count the entries free in the next cycle for STB2's write-out credit. An
  // entry that a job still holds counts only once it is idle, because only a
  // granted job can make a free entry busy, and jobs are granted to valid ones.
  // The count leaves out the store, whose line compare arrives late, and the
  // store then takes one off it.
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_d;
  logic [CreditW-1:0] credit_kept;
  logic store_takes;

  always_comb begin
    credit_kept = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      credit_kept = credit_kept + CreditW'(!valid_kept[i] && !busy_i[i]);
    end
  end

  assign store_takes = |(store_sets & ~valid_kept & ~busy_i);
  assign credit_d = store_takes ? credit_kept - CreditW'(1) : credit_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (drop_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      wait_q <= '0;
      phase_q <= '0;
      purge_q <= '0;
      purge_phase_q <= '0;
      stale_q <= '0;
      next_q <= '0;
      read_valid_q <= '0;
    end else if (drop_i) begin
      valid_q <= '0;
      wait_q <= '0;
      purge_q <= '0;
      stale_q <= '0;
      read_valid_q <= '0;
    end else begin
      valid_q <= valid_d;
      wait_q <= wait_d;
      phase_q <= phase_d;
      purge_q <= purge_d;
      purge_phase_q <= purge_phase_d;
      stale_q <= stale_d;
      read_valid_q <= read_valid_d;
      if (job_grant_i) begin
        next_q <= (job_idx_o == IdxW'(Entries - 1)) ? '0 : job_idx_o + IdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= line_d;
    alias_q <= alias_d;
    purge_alias_q <= purge_alias_d;
    mask_q <= mask_d;
    data_q <= data_d;
    read_line_q <= read_line_d;
  end

`ifndef SYNTHESIS
  // At most one entry per line
  for (genvar i = 0; i < Entries; i++) begin : g_unique
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])))
      else $error("write buffer entries %0d and %0d share a line", i, j);
    end
  end

  // Entries waiting for a fill have their READ tracked
  for (genvar i = 0; i < Entries; i++) begin : g_wait
    logic tracked;
    always_comb begin
      tracked = 1'b0;
      for (int unsigned r = 0; r < ReadSlots; r++) begin
        if (read_valid_q[r] && (read_line_q[r] == line_q[i])) begin
          tracked = 1'b1;
        end
      end
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[i] && wait_q[i] |-> tracked)
    else $error("write buffer entry %0d waits for an untracked fill", i);
  end

  // An entry without bytes exists only to purge other aliases
  for (genvar i = 0; i < Entries; i++) begin : g_purge
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] && (mask_q[i] == '0) |-> purge_q[i])
    else $error("write buffer entry %0d holds no bytes and no purge", i);
  end

  // Drop only with no store arriving and no READ outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |-> !store_valid_i && !(|read_valid_q))
  else $error("write buffer dropped with a store or READ in flight");

  // Occupancy and acceptance
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy == CountW'(Entries) && !(|store_match) |-> !store_ready_o)
  else $error("write buffer accepted a store while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_fire && !(|store_match) |-> |free)
  else $error("write buffer allocated without a free entry");

  // The credit never promises an entry that is not free
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= 32'($countones(free)))
  else $error("write buffer credit above its free entries");

  // The store makes at most one entry valid, and the split credit count agrees
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(store_sets))
  else $error("write buffer store made several entries valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_d) == 32'($countones(
      ~valid_d & ~busy_i
  )))
  else $error("write buffer credit differs from its free entries");

  // READ tracking never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_own && !read_known |-> !(&read_valid_q))
  else $error("READ tracking table full");
`endif

  // Store identifiers and barriers concern the drain only
  logic unused_store;
  assign unused_store = ^{store_i.sq_id, store_i.barrier, store_i.pa[2:0]};

endmodule
