// Address generation and reroute

module csl_agu
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    // Assertions disable on the reset, which lint counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic       [SLICES-1:0] issue_valid_i,
    output logic       [SLICES-1:0] issue_ready_o,
    input  csl_issue_t [SLICES-1:0] issue_i,
    input  logic       [SLICES-1:0] slot_allow_i,

    output logic     [SLICES-1:0] e1_valid_o,
    output csl_uop_t [SLICES-1:0] e1_uop_o,

    output logic     [SLICES-1:0] reroute_valid_o,
    output csl_uop_t [SLICES-1:0] reroute_uop_o,
    input  logic     [SLICES-1:0] reroute_pop_i,

    input logic       flush_valid_i,
    input csl_flush_t flush_i,

    input  csl_bank_map_e bank_map_i,
    input  logic          translate_i,
    input  logic          issue_hold_i,
    output logic          idle_o,

    output logic [SLICES-1:0] ev_reroute_o
);

  localparam int unsigned Depth = Cfg.reroute_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned WideCountW = $clog2(Depth + 3 * SLICES + 1);
  localparam int unsigned OffsetW = 12;
  localparam int unsigned NextOffsetW = OffsetW + 1;
  localparam int unsigned HighW = XLEN - OffsetW;
  localparam int unsigned LowW = 8;
  localparam int unsigned StepW = 8;
  localparam int unsigned StepBytes = (HighW + StepW - 1) / StepW;
  localparam int unsigned BankLsb = LINE_OFFSET_W;
  localparam int unsigned GranuleOffsetW = 3;
  localparam int unsigned CanonicalLsb = 47;
  localparam int unsigned LaneW = 2 * GRANULE_BYTES;
  localparam int unsigned CopyWait = 32;
  localparam int unsigned AgeW = $clog2(CopyWait + 1);

  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WideCountW-1:0] wide_count_t;
  typedef logic [AgeW-1:0] age_t;

  function automatic age_t older_by_one(age_t age);
    return (age == age_t'(CopyWait)) ? age : age + 1'b1;
  endfunction

  // Map the bank bits of an address to the slice that owns it
  function automatic slice_t target_of(logic [1:0] bank_bits, logic slice_low, logic narrow);
    slice_t target;
    if (Cfg.variant == VARIANT_B) begin
      target = {bank_bits[0], slice_low & ~narrow};
    end else if (narrow) begin
      target = {1'b0, bank_bits[0]};
    end else begin
      target = bank_bits;
    end
    return target;
  endfunction

  // Whether a µop of a slice can be rerouted into the queue of a bank. In variant B a reroute keeps
  // the low bit of its port, so each slice reaches one queue only.
  function automatic logic reaches(slice_t slice, slice_t bank, logic narrow);
    logic found;
    found = 1'b0;
    for (int bits = 0; bits < 4; bits++) begin
      if (target_of(2'(bits), slice[0], narrow) == bank) begin
        found = 1'b1;
      end
    end
    return found && (bank != slice);
  endfunction

  // Carry-free A+B=K check of the bank bits
  function automatic logic bank_matches(logic [LowW-1:0] a, logic [LowW-1:0] b, slice_t slice,
                                        logic narrow);
    logic [BankLsb:0] low_sum;
    logic carry6;
    logic carry7;
    logic k6;
    logic k7;
    logic ok6;
    logic ok7;
    low_sum = {1'b0, a[BankLsb-1:0]} + {1'b0, b[BankLsb-1:0]};
    carry6  = low_sum[BankLsb];
    if (Cfg.variant == VARIANT_B) begin
      k6 = slice[1];
      k7 = 1'b0;
    end else if (narrow) begin
      k6 = slice[0];
      k7 = 1'b0;
    end else begin
      k6 = slice[0];
      k7 = slice[1];
    end
    ok6 = (a[6] ^ b[6] ^ k6) == carry6;
    carry7 = (a[6] & b[6]) | ((a[6] ^ b[6]) & ~k6);
    ok7 = (a[7] ^ b[7] ^ k7) == carry7;
    if (Cfg.variant == VARIANT_B) begin
      return ok6 & ~(narrow & slice[0]);
    end else if (narrow) begin
      return ok6 & ~slice[1];
    end
    return ok6 & ok7;
  endfunction

  // Step a page number by one, up or down, as a carry select over bytes. The
  // flags of the bytes (all ones, all zeros) are registered at issue, so the
  // carry into a byte is a short AND of flops and no carry can ripple through
  // the whole page, however synthesis builds the byte adders.
  function automatic logic [HighW-1:0] page_select(
      logic [HighW-1:0] page, logic [StepBytes-1:0] ones, logic [StepBytes-1:0] zeros, logic up,
      logic down);
    logic [StepBytes*StepW-1:0] padded;
    logic [HighW-1:0] selected;
    logic [StepW-1:0] part;
    logic [StepW-1:0] moved;
    logic carry_up;
    logic carry_down;
    padded = (StepBytes * StepW)'(page);
    carry_up = up;
    carry_down = down;
    for (int i = 0; i < StepBytes; i++) begin
      part  = padded[i*StepW+:StepW];
      moved = carry_up ? part + 1'b1 : carry_down ? part - 1'b1 : part;
      for (int b = 0; b < StepW; b++) begin
        if (i * StepW + b < HighW) begin
          selected[i*StepW+b] = moved[b];
        end
      end
      carry_up   = carry_up & ones[i];
      carry_down = carry_down & zeros[i];
    end
    return selected;
  endfunction

  function automatic logic [GRANULE_BYTES-1:0] size_mask(mem_size_e size);
    logic [GRANULE_BYTES-1:0] mask;
    unique case (size)
      SIZE_B:  mask = 8'h01;
      SIZE_H:  mask = 8'h03;
      SIZE_W:  mask = 8'h0f;
      default: mask = 8'hff;
    endcase
    return mask;
  endfunction

  function automatic logic flushed(logic is_store, lq_id_t lq_id, sq_id_t sq_id, logic valid,
                                   csl_flush_t flush);
    logic younger;
    younger = is_store ? !sq_entry_older(sq_id, flush.sq_id) : !lq_entry_older(lq_id, flush.lq_id);
    return valid && younger;
  endfunction

  // Two banks, or one bank a pair in variant B
  logic narrow;

  assign narrow = (bank_map_i == MAP_FENCED) || (Cfg.banks == 2);

  // Plan queue room with a registered copy of the map, which keeps the map
  // input off the room count. The copy is a cycle late after a map change, so
  // no slice is made ready in that cycle.
  logic plan_narrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_narrow_q <= (Cfg.banks == 2);
    end else begin
      plan_narrow_q <= narrow;
    end
  end

  // Slice state
  logic [SLICES-1:0] ready_q;
  logic [SLICES-1:0] e1_valid_q;
  logic [SLICES-1:0] second_q;
  logic [SLICES-1:0] slot_q;
  logic [SLICES-1:0] grant_q;
  csl_issue_t [SLICES-1:0] e1_issue_q;
  logic [SLICES-1:0] copy_q;
  logic [SLICES-1:0] issue_pair;
  logic [SLICES-1:0] issue_copy;
  logic [SLICES-1:0] issue_drop;
  logic [SLICES-1:0][OffsetW-1:0] e1_low_q;
  logic [SLICES-1:0][OffsetW-1:GranuleOffsetW] e1_next_low_q;
  logic [SLICES-1:0][1:0] e1_step_q;
  logic [SLICES-1:0][1:0] e1_next_step_q;
  logic [SLICES-1:0][StepBytes-1:0] e1_ones_q;
  logic [SLICES-1:0][StepBytes-1:0] e1_zeros_q;

  // Second part, formed beside the first
  csl_uop_t [SLICES-1:0] second_uop_q;
  csl_uop_t [SLICES-1:0] second_uop;
  logic [SLICES-1:0] second_match_q;

  // Bank decode of the µop in E1, made at issue
  logic [SLICES-1:0] e1_match_q;
  logic [SLICES-1:0] e1_split_q;
  logic [SLICES-1:0] e1_next_match_q;
  slice_t [SLICES-1:0] e1_target_q;
  slice_t [SLICES-1:0] e1_next_target_q;
  slice_t [SLICES-1:0] second_target_q;

  // Slice decode
  logic [SLICES-1:0] abk_match;
  logic [SLICES-1:0] needs_split;
  logic [SLICES-1:0] nfs_store;
  slice_t [SLICES-1:0] part_target;
  slice_t [SLICES-1:0] next_target;
  logic [SLICES-1:0] direct;
  logic [SLICES-1:0] part_done;
  logic [SLICES-1:0] copy_late;
  age_t [SLICES-1:0] age_q;
  logic [SLICES-1:0] present;
  logic [SLICES-1:0] append;
  logic [SLICES-1:0] push;
  logic [SLICES-1:0] kill;
  logic [SLICES-1:0] busy_next;
  logic [SLICES-1:0] open;
  logic [SLICES-1:0] need_grant;
  slice_t [SLICES-1:0] grant_target;
  csl_uop_t [SLICES-1:0] first_uop;
  csl_uop_t [SLICES-1:0] next_uop;
  csl_uop_t [SLICES-1:0] part_uop;

  // Budget
  count_t [SLICES-1:0] count_q;
  wide_count_t [SLICES-1:0] push_count;
  wide_count_t [SLICES-1:0] ask_count;
  wide_count_t [SLICES-1:0] reserved;
  wide_count_t [SLICES-1:0] room;
  wide_count_t [SLICES-1:0] ahead;
  logic [SLICES-1:0] grant;
  slice_t rotate_q;

  // Next cycle's readiness
  logic [SLICES-1:0] issued;
  logic [SLICES-1:0] issue_split;
  slice_t [SLICES-1:0] issue_target;
  slice_t [SLICES-1:0] issue_next_target;
  wide_count_t [SLICES-1:0] load_ahead;
  logic [SLICES-1:0] ready_d;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam slice_t Slice = slice_t'(s);
    logic [LaneW-1:0] lane_mask;
    logic [LaneW-1:0][7:0] lane_data;
    logic [GranuleOffsetW-1:0] granule_offset;
    logic [LowW-1:0] issue_low;
    logic [GranuleOffsetW:0] issue_end;
    logic [1:0] issue_next_bits;
    logic issue_nfs;
    logic [NextOffsetW-1:0] issue_offset;
    logic [NextOffsetW-1:0] issue_next_offset;
    logic [OffsetW:0] issue_page;
    logic [OffsetW:0] issue_next_page;
    logic [StepBytes*StepW-1:0] issue_high;
    logic [StepBytes-1:0] issue_ones;
    logic [StepBytes-1:0] issue_zeros;
    logic [XLEN-1:0] va;
    logic [XLEN-1:0] next_va;

    assign abk_match[s] = second_q[s] ? second_match_q[s] : e1_match_q[s];

    // Take the split and the banks from the decode made at issue. The map
    // cannot change between issue and E1, because a fence waits for idle
    // slices before it changes the map.
    assign granule_offset = e1_low_q[s][GranuleOffsetW-1:0];

    // Select each part's page from the base page and the flags and low sums
    // found at issue
    assign va = {
      page_select(
          e1_issue_q[s].base[XLEN-1:OffsetW],
          e1_ones_q[s],
          e1_zeros_q[s],
          e1_step_q[s][1],
          e1_step_q[s][0]
      ),
      e1_low_q[s]
    };
    assign next_va = {
      page_select(
          e1_issue_q[s].base[XLEN-1:OffsetW],
          e1_ones_q[s],
          e1_zeros_q[s],
          e1_next_step_q[s][1],
          e1_next_step_q[s][0]
      ),
      e1_next_low_q[s],
      GranuleOffsetW'(0)
    };
    assign needs_split[s] = !second_q[s] && e1_split_q[s];
    assign nfs_store[s] = e1_issue_q[s].is_store && e1_issue_q[s].nfs;
    assign part_target[s] = second_q[s] ? second_target_q[s] : e1_target_q[s];
    assign next_target[s] = e1_next_target_q[s];
    assign direct[s] = nfs_store[s] || abk_match[s];

    // Form the part in granule lanes
    assign lane_mask = {{GRANULE_BYTES{1'b0}}, size_mask(e1_issue_q[s].size)} << granule_offset;
    assign lane_data = e1_issue_q[s].is_store ? {{XLEN{1'b0}}, e1_issue_q[s].store_data} <<
        {granule_offset, 3'b000} : '0;

    always_comb begin
      first_uop[s] = '0;
      first_uop[s].kind = e1_issue_q[s].is_store ? UOP_STORE : UOP_LOAD;
      first_uop[s].size = e1_issue_q[s].size;
      first_uop[s].is_unsigned = e1_issue_q[s].is_unsigned;
      first_uop[s].lq_id = e1_issue_q[s].lq_id;
      first_uop[s].sq_id = e1_issue_q[s].sq_id;
      first_uop[s].skip_stb1 = e1_issue_q[s].skip_stb1;
      first_uop[s].nfs = e1_issue_q[s].nfs;
      first_uop[s].pair_copy = copy_q[s];
      next_uop[s] = first_uop[s];

      first_uop[s].va = va;
      first_uop[s].mask = lane_mask[GRANULE_BYTES-1:0];
      first_uop[s].data = lane_data[GRANULE_BYTES-1:0];
      first_uop[s].split = needs_split[s];
      first_uop[s].agu_fault = translate_i &&
          !((&va[XLEN-1:CanonicalLsb]) || !(|va[XLEN-1:CanonicalLsb]));

      next_uop[s].va = next_va;
      next_uop[s].mask = lane_mask[LaneW-1:GRANULE_BYTES];
      next_uop[s].data = lane_data[LaneW-1:GRANULE_BYTES];
      next_uop[s].split = 1'b1;
      next_uop[s].part = 1'b1;
    end

    // Check the second part's address as it leaves its register, which keeps
    // the check off the second add
    always_comb begin
      second_uop[s] = second_uop_q[s];
      second_uop[s].agu_fault = translate_i && !((&second_uop_q[s].va[XLEN-1:CanonicalLsb]) ||
                                                 !(|second_uop_q[s].va[XLEN-1:CanonicalLsb]));
    end

    assign part_uop[s] = second_q[s] ? second_uop[s] : first_uop[s];

    // Send the part on: the first part of an accepted µop always has its slot
    // or its queue room, and a second part waits for a promised slot or a grant.
    // A pair copy that has waited CopyWait cycles is discarded instead, so that it
    // reaches no bank after its SQ id could be given out again.
    assign copy_late[s] = copy_q[s] && (age_q[s] == age_t'(CopyWait));
    assign part_done[s] = !second_q[s] || copy_late[s] || (direct[s] ? slot_q[s] : grant_q[s]);
    assign kill[s] = flushed(
        e1_issue_q[s].is_store, e1_issue_q[s].lq_id, e1_issue_q[s].sq_id, flush_valid_i, flush_i
    );
    assign present[s] = e1_valid_q[s] && direct[s] && part_done[s] && !copy_late[s] && !kill[s];
    assign append[s] = e1_valid_q[s] && !direct[s] && part_done[s] && !copy_late[s];
    assign push[s] = append[s] && !kill[s];

    assign e1_valid_o[s] = present[s];
    assign e1_uop_o[s] = part_uop[s];
    assign ev_reroute_o[s] = push[s];

    // Hold the slice while a second part remains
    assign busy_next[s] = e1_valid_q[s] && (needs_split[s] || !part_done[s]);

    // Open the port only while E1 is free for the next cycle. The split of
    // the µop accepted last cycle is known here from its registered decode.
    assign open[s] = ready_q[s] && !busy_next[s];

    // Decode the µop issued this cycle for its bank, reroute and split. The
    // decode goes only into the E1 registers, never into readiness.
    assign issued[s] = issue_valid_i[s] && issue_ready_o[s];
    assign issue_low = issue_i[s].base[LowW-1:0] + issue_i[s].offset[LowW-1:0];
    assign issue_nfs = issue_i[s].is_store && issue_i[s].nfs;
    assign issue_end = {1'b0, issue_low[GranuleOffsetW-1:0]} +
        ((GranuleOffsetW + 1)'(1) << issue_i[s].size);
    assign issue_split[s] = issue_end > (GranuleOffsetW + 1)'(GRANULE_BYTES);

    // Add the page offsets of both parts at issue, and flag the bytes of the
    // base page that a step up or down carries through. Each page is the base
    // page, the one above or the one below, chosen by the part's carry out of
    // the page offset and the sign of its offset, so E1 needs no 64-bit add.
    assign issue_offset = {issue_i[s].offset[OffsetW-1], issue_i[s].offset};
    assign issue_next_offset = issue_offset + NextOffsetW'(GRANULE_BYTES);
    assign issue_page = {1'b0, issue_i[s].base[OffsetW-1:0]} + {1'b0, issue_offset[OffsetW-1:0]};
    assign issue_next_page = {1'b0, issue_i[s].base[OffsetW-1:0]} +
        {1'b0, issue_next_offset[OffsetW-1:0]};
    assign issue_high = (StepBytes * StepW)'(issue_i[s].base[XLEN-1:OffsetW]);
    for (genvar i = 0; i < StepBytes; i++) begin : g_flag
      assign issue_ones[i]  = &issue_high[i*StepW+:StepW];
      assign issue_zeros[i] = !(|issue_high[i*StepW+:StepW]);
    end
    assign issue_next_bits = issue_low[BankLsb+1:BankLsb] +
        2'(issue_low[BankLsb-1:GranuleOffsetW] == '1);
    assign issue_target[s] = issue_nfs ? Slice : target_of(
        issue_low[BankLsb+1:BankLsb], Slice[0], narrow
    );
    assign issue_next_target[s] = issue_nfs ? Slice : target_of(issue_next_bits, Slice[0], narrow);

    // Ask for queue room for a second part bound to another bank
    always_comb begin
      need_grant[s]   = 1'b0;
      grant_target[s] = part_target[s];
      if (e1_valid_q[s] && needs_split[s] && (next_target[s] != Slice)) begin
        need_grant[s]   = 1'b1;
        grant_target[s] = next_target[s];
      end else if (e1_valid_q[s] && second_q[s] && !part_done[s] && !direct[s]) begin
        need_grant[s] = 1'b1;
      end
    end

    // Advance the slice
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e1_valid_q[s] <= 1'b0;
        second_q[s] <= 1'b0;
        slot_q[s] <= 1'b0;
        grant_q[s] <= 1'b0;
        age_q[s] <= '0;
      end else begin
        slot_q[s]  <= slot_allow_i[s];
        grant_q[s] <= grant[s];
        age_q[s]   <= older_by_one(age_q[s]);
        if (e1_valid_q[s] && !kill[s] && needs_split[s]) begin
          second_q[s] <= 1'b1;
        end else if (e1_valid_q[s] && !kill[s] && !part_done[s]) begin
          second_q[s] <= 1'b1;
        end else begin
          age_q[s] <= '0;
          e1_valid_q[s] <= issue_valid_i[s] && issue_ready_o[s] && !issue_drop[s] && !flushed(
              issue_i[s].is_store, issue_i[s].lq_id, issue_i[s].sq_id, flush_valid_i, flush_i
          );
          second_q[s] <= 1'b0;
        end
      end
    end

    // Hold the second part and its bank check while it waits in E1
    always_ff @(posedge clk_i) begin
      if (!second_q[s]) begin
        second_uop_q[s] <= next_uop[s];
        second_match_q[s] <= e1_next_match_q[s];
        second_target_q[s] <= next_target[s];
      end
    end

    // Capture the port whenever the slice is open, because its µop in E1
    // then leaves in this cycle. The enable of these registers then comes
    // from registers, not from the late handshake, and e1_valid_q alone
    // says whether a µop was accepted.
    always_ff @(posedge clk_i) begin
      if (open[s]) begin
        e1_issue_q[s] <= issue_i[s];
        copy_q[s] <= issue_copy[s];
        e1_low_q[s] <= issue_page[OffsetW-1:0];
        e1_next_low_q[s] <= issue_next_page[OffsetW-1:GranuleOffsetW];
        e1_step_q[s] <= {
          issue_page[OffsetW] && !issue_offset[NextOffsetW-1],
          !issue_page[OffsetW] && issue_offset[NextOffsetW-1]
        };
        e1_next_step_q[s] <= {
          issue_next_page[OffsetW] && !issue_next_offset[NextOffsetW-1],
          !issue_next_page[OffsetW] && issue_next_offset[NextOffsetW-1]
        };
        e1_ones_q[s] <= issue_ones;
        e1_zeros_q[s] <= issue_zeros;
        e1_match_q[s] <= bank_matches(
            issue_i[s].base[LowW-1:0], issue_i[s].offset[LowW-1:0], Slice, narrow
        );
        e1_split_q[s] <= issue_split[s];
        e1_next_match_q[s] <= target_of(issue_next_bits, Slice[0], narrow) == Slice;
        e1_target_q[s] <= issue_target[s];
        e1_next_target_q[s] <= issue_next_target[s];
      end
    end
  end

  // Mark the upper half of a pair-issued store. It writes the STB1 of its bank and is hidden
  // from every unit behind the banks, so the store executes once. Under the fenced map the
  // upper bank is idle, so the upper half is discarded. A store offered before a BANKS write
  // can be accepted after the fence as a pair in that map.
  for (genvar s = 0; s < SLICES; s++) begin : g_pair
    localparam int unsigned Partner = s ^ 1;
    localparam logic Upper = (s % 2) == 1;
    assign issue_pair[s] = (Cfg.variant == VARIANT_B) && Upper && issued[s] && issued[Partner] &&
        issue_i[s].is_store && issue_i[Partner].is_store && issue_i[s].pair_issue &&
        issue_i[Partner].pair_issue && !issue_i[s].nfs && !issue_i[Partner].nfs &&
        (issue_i[s].sq_id == issue_i[Partner].sq_id);
    assign issue_copy[s] = issue_pair[s] && pairs_replicated(Cfg, bank_map_i);
    assign issue_drop[s] = issue_pair[s] && !pairs_replicated(Cfg, bank_map_i);
  end

  // Count the pushes of this cycle into each queue
  always_comb begin
    for (int b = 0; b < SLICES; b++) begin
      push_count[b] = '0;
      for (int s = 0; s < SLICES; s++) begin
        if (append[s] && part_target[s] == slice_t'(b)) begin
          push_count[b] = push_count[b] + 1'b1;
        end
      end
    end
  end

  // Count the second parts that ask for room, and the open slices that can reroute into each
  // queue. An open slice may accept a µop in this cycle whose bank readiness cannot see.
  always_comb begin
    for (int b = 0; b < SLICES; b++) begin
      ask_count[b] = '0;
      reserved[b]  = '0;
      for (int s = 0; s < SLICES; s++) begin
        if (need_grant[s] && grant_target[s] == slice_t'(b)) begin
          ask_count[b] = ask_count[b] + 1'b1;
        end
        if (open[s] && reaches(slice_t'(s), slice_t'(b), plan_narrow_q)) begin
          reserved[b] = reserved[b] + 1'b1;
        end
      end
    end
  end

  // Grant queue room to second parts, out of the room left after the entries set aside for the
  // open slices. Parts that already wait go ahead of new ones, so a new split cannot starve them.
  always_comb begin
    wide_count_t used;
    for (int b = 0; b < SLICES; b++) begin
      used = wide_count_t'(count_q[b]) + push_count[b] + reserved[b];
      room[b] = (used >= wide_count_t'(Depth)) ? '0 : wide_count_t'(Depth) - used;
    end
    for (int s = 0; s < SLICES; s++) begin
      ahead[s] = '0;
      for (int t = 0; t < SLICES; t++) begin
        if (t != s && need_grant[t] && grant_target[t] == grant_target[s] &&
            ((second_q[t] && !second_q[s]) || (second_q[t] == second_q[s] && t < s))) begin
          ahead[s] = ahead[s] + 1'b1;
        end
      end
      grant[s] = need_grant[s] && (ahead[s] < room[grant_target[s]]);
    end
  end

  // Bound each queue at the end of the next cycle: its entries, this cycle's pushes, every
  // second part that asks (granted or not) and one entry for each open slice that reaches it.
  // Pops of this cycle are left out, because they come late from the bank arbiters.
  always_comb begin
    for (int b = 0; b < SLICES; b++) begin
      load_ahead[b] = wide_count_t'(count_q[b]) + push_count[b] + ask_count[b] + reserved[b];
    end
  end

  // Set aside one entry in every queue that a slice made ready can reroute to, in rotating order.
  // The order is worked out for every rotation and the registered one is taken last, which keeps
  // the rotation select out of the chain.
  logic [SLICES-1:0][SLICES-1:0] ready_rotation;

  always_comb begin
    wide_count_t [SLICES-1:0] room_left;
    wide_count_t [SLICES-1:0] left;
    slice_t slice;
    logic fits;
    for (int b = 0; b < SLICES; b++) begin
      room_left[b] = (load_ahead[b] >= wide_count_t'(Depth)) ? '0 :
          wide_count_t'(Depth) - load_ahead[b];
    end
    for (int rotation = 0; rotation < SLICES; rotation++) begin
      left = room_left;
      ready_rotation[rotation] = '0;
      for (int k = 0; k < SLICES; k++) begin
        slice = slice_t'(rotation) + slice_t'(k + 1);
        fits  = 1'b1;
        for (int b = 0; b < SLICES; b++) begin
          if (reaches(slice, slice_t'(b), plan_narrow_q) && left[b] == '0) begin
            fits = 1'b0;
          end
        end
        ready_rotation[rotation][slice] = fits;
        if (fits) begin
          for (int b = 0; b < SLICES; b++) begin
            if (reaches(slice, slice_t'(b), plan_narrow_q)) begin
              left[b] = left[b] - 1'b1;
            end
          end
        end
      end
    end
  end

  assign ready_d = (narrow == plan_narrow_q) ? ready_rotation[rotate_q] : '0;

  // Readiness comes from registers, and only the slot promise and the hold gate it
  assign issue_ready_o = open & slot_allow_i & {SLICES{!issue_hold_i}};

  // Report no µop held in E1 or in a reroute queue
  always_comb begin
    idle_o = !(|e1_valid_q);
    for (int b = 0; b < SLICES; b++) begin
      if (count_q[b] != '0) begin
        idle_o = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
      ready_q  <= '0;
    end else begin
      rotate_q <= rotate_q + 1'b1;
      ready_q  <= ready_d;
    end
  end

  // Reroute queues, one per target bank, head at entry zero
  for (genvar b = 0; b < SLICES; b++) begin : g_queue
    csl_uop_t [Depth-1:0] entry_q;
    csl_uop_t [Depth-1:0] entry_d;
    logic [Depth-1:0] dead_q;
    logic [Depth-1:0] dead_d;
    logic [Depth-1:0] killed;
    logic [Depth-1:0] occupied;
    csl_uop_t [Depth-1:0] entry_in;
    logic [Depth-1:0] dead_in;
    age_t [Depth-1:0] entry_age_q;
    age_t [Depth-1:0] entry_age_d;
    age_t [Depth-1:0] age_in;
    logic [Depth-1:0] expired;
    logic [SLICES-1:0] take;
    wide_count_t [SLICES-1:0] place;
    wide_count_t total_in;
    logic shift;
    count_t count_d;
    wide_count_t total;

    // Mark the entries that a flush removes. A marked entry stays until it
    // reaches the head and leaves from there unshown, so the flush compare
    // feeds only the mark.
    for (genvar i = 0; i < Depth; i++) begin : g_mark
      assign killed[i] = flushed(
          entry_q[i].kind == UOP_STORE, entry_q[i].lq_id, entry_q[i].sq_id, flush_valid_i, flush_i
      );
      assign occupied[i] = count_q[b] > count_t'(i);
      assign expired[i] = occupied[i] && entry_q[i].pair_copy && (older_by_one(
          entry_age_q[i]
      ) == age_t'(CopyWait));
    end

    assign reroute_valid_o[b] = (count_q[b] != '0) && !dead_q[0] && !killed[0];
    assign reroute_uop_o[b]   = entry_q[0];

    // Place this cycle's parts behind the entries, in slice order
    always_comb begin
      wide_count_t position;
      position = wide_count_t'(count_q[b]);
      for (int s = 0; s < SLICES; s++) begin
        take[s]  = append[s] && part_target[s] == slice_t'(b);
        place[s] = position;
        if (take[s]) begin
          position = position + 1'b1;
        end
      end
      total_in = position;
    end

    // Write the parts. A part that the flush of this cycle kills is written
    // already marked, and so is a pair copy that reaches CopyWait cycles.
    always_comb begin
      entry_in = entry_q;
      dead_in  = dead_q | (killed & occupied) | expired;
      for (int i = 0; i < Depth; i++) begin
        age_in[i] = older_by_one(entry_age_q[i]);
      end
      for (int s = 0; s < SLICES; s++) begin
        if (take[s] && place[s] < wide_count_t'(Depth)) begin
          entry_in[place[s][CountW-1:0]] = part_uop[s];
          age_in[place[s][CountW-1:0]] = older_by_one(age_q[s]);
          dead_in[place[s][CountW-1:0]] = kill[s] ||
              (copy_q[s] && (older_by_one(age_q[s]) == age_t'(CopyWait)));
        end
      end
    end

    // Shift out the head when the bank pops it or when it is marked. The
    // pop comes late from the bank arbiter, so it only selects the shift.
    assign shift = reroute_pop_i[b] || ((count_q[b] != '0) && dead_q[0]);
    for (genvar i = 0; i < Depth; i++) begin : g_shift
      localparam int unsigned Next = (i + 1 < Depth) ? i + 1 : i;
      assign entry_d[i] = shift ? entry_in[Next] : entry_in[i];
      assign entry_age_d[i] = shift ? age_in[Next] : age_in[i];
      assign dead_d[i] = shift ? dead_in[Next] : dead_in[i];
    end

    assign total   = total_in - wide_count_t'(shift);
    assign count_d = (total > wide_count_t'(Depth)) ? count_t'(Depth) : count_t'(total);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[b] <= '0;
        dead_q <= '0;
      end else begin
        count_q[b] <= count_d;
        dead_q <= dead_d;
      end
    end

    always_ff @(posedge clk_i) begin
      entry_q <= entry_d;
      entry_age_q <= entry_age_d;
    end

`ifndef SYNTHESIS
    // Queue never overflows, even without a pop, because the parts are placed behind the entries
    // before the shift
    assert property (@(posedge clk_i) disable iff (!rst_ni) total_in <= wide_count_t'(Depth))
    else $error("reroute queue %0d overflows", b);

    // Entries, pushes and the room set aside for open slices fit the queue, so a grant never
    // takes an entry that an accepted µop needs
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wide_count_t'(count_q[b]) + push_count[b] + reserved[b] <= wide_count_t'(Depth))
    else $error("reroute queue %0d has no room for the open slices", b);

    // Show a pair copy only within CopyWait cycles of its issue
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reroute_valid_o[b] && entry_q[0].pair_copy |-> entry_age_q[0] < age_t'(CopyWait))
    else $error("reroute queue %0d showed a pair copy past its wait", b);

    // Pop only a shown head
    assert property (@(posedge clk_i) disable iff (!rst_ni) reroute_pop_i[b] |-> reroute_valid_o[b])
    else $error("reroute queue %0d popped while empty", b);

    // Head is stable until popped, flushed or discarded as a late pair copy
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reroute_valid_o[b] && !reroute_pop_i[b] && !flush_valid_i && !expired[0]
        |=> (reroute_valid_o[b] || flush_valid_i) && $stable(
        reroute_uop_o[b]
    ))
    else $error("reroute queue %0d head changed before pop", b);

`endif
  end

`ifndef SYNTHESIS
  // Check the issue ports from the second cycle after reset, because the core may drive noise
  // on them until then
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Hold one entry for every other slice, because the first cycle after a map change plans room
  // under the old map
  initial begin
    assert (Depth >= SLICES - 1)
    else $error("reroute queues of %0d entries are too shallow", Depth);
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_check
    localparam slice_t Slice = slice_t'(s);
    logic [1:0] sum_bank_bits;
    logic sum_match;

    assign sum_bank_bits = part_uop[s].va[BankLsb+1:BankLsb];
    assign sum_match = (Cfg.variant == VARIANT_B) ?
        (sum_bank_bits[0] == Slice[1]) && !(narrow && Slice[0]) :
        narrow ? (sum_bank_bits[0] == Slice[0] && !Slice[1]) : (sum_bank_bits == Slice);

    // A+B=K equals the bank bits of the full sum
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_q[s] |-> abk_match[s] == sum_match)
    else $error("slice %0d bank check differs from the sum", s);

    // Issue is held stable until accepted, unless flushed or the other half of a pair-issued
    // store went alone
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q && issue_valid_i[s] && !issue_ready_o[s] && !flush_valid_i &&
        !(issue_i[s].pair_issue && issued[s^1])
        |=> issue_valid_i[s] && $stable(
        issue_i[s]
    ))
    else $error("slice %0d issue changed before acceptance", s);

    // Accept only into a free E1
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ready_o[s] |-> !busy_next[s])
    else $error("slice %0d ready while busy", s);

    // Accept only into a promised slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ready_o[s] |-> slot_allow_i[s])
    else $error("slice %0d ready without a slot", s);

    // Present only in a promised slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_o[s] |-> $past(
        slot_allow_i[s]
    ))
    else $error("slice %0d presented without a slot", s);

    // Present only parts of this bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e1_valid_o[s] && !nfs_store[s] |-> part_target[s] == Slice)
    else $error("slice %0d presented a part of bank %0d", s, part_target[s]);

    // Present a pair copy only within CopyWait cycles of its issue
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e1_valid_o[s] && copy_q[s] |-> age_q[s] < age_t'(CopyWait))
    else $error("slice %0d presented a pair copy past its wait", s);

    // Accept nothing while issue is held
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_hold_i |-> !issue_ready_o[s])
    else $error("slice %0d ready while issue is held", s);

    // Execute a store once, with at most a hidden copy beside it. An AMO carries the SQ id of
    // the next store, so stores that may not forward are left out.
    for (genvar t = s + 1; t < SLICES; t++) begin : g_once
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          e1_valid_q[s] && e1_valid_q[t] && e1_issue_q[s].is_store && e1_issue_q[t].is_store &&
          !e1_issue_q[s].nfs && !e1_issue_q[t].nfs && !copy_q[s] && !copy_q[t] |->
          e1_issue_q[s].sq_id != e1_issue_q[t].sq_id)
      else $error("store accepted on slices %0d and %0d", s, t);
    end
  end
`endif

endmodule
