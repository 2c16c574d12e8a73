// STB2 store replay

module csl_stb2_replay
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned Width = Depth * Parts,
    localparam int unsigned Maps = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Parts whose walk has ended without a fault
    input logic [Width-1:0] due_i,
    input logic [Depth-1:0] head_above_i,
    input logic [Depth-1:0] removed_i,

    // Payload of the entries
    input logic      [        Depth-1:0]      wrap_i,
    input logic      [        Depth-1:0]      split_i,
    input logic      [        Depth-1:0]      nfs_i,
    input logic      [        Depth-1:0]      skip_i,
    input mem_size_e                          size_i [Depth],
    input lq_id_t                             lq_id_i[Depth],
    input va_t                                va_i   [Depth][Parts],
    input logic      [GRANULE_BYTES-1:0]      mask_i [Depth][Parts],
    input logic      [GRANULE_BYTES-1:0][7:0] data_i [Depth][Parts],

    // Replay port of each bank
    output logic     [SLICES-1:0] replay_valid_o,
    output csl_uop_t [SLICES-1:0] replay_uop_o,
    input  logic     [SLICES-1:0] replay_ready_i,

    // Parts taken into a replay register
    output logic [Width-1:0] sent_o,

    // Bank map in force, and no new offer while held
    input csl_bank_map_e bank_map_i,
    input logic          hold_i
);

  localparam int unsigned GroupParts = 16;
  localparam int unsigned GroupW = $clog2(GroupParts);
  localparam int unsigned Groups = (Width + GroupParts - 1) / GroupParts;
  localparam int unsigned FindW = (Groups > GroupParts) ? Groups : GroupParts;

  typedef logic [GroupParts-1:0] group_t;
  typedef logic [FindW-1:0] find_t;

  // Bank that replays a store part. A replicated pair serves even SQ indices on its lower bank and
  // odd ones on its upper bank, and a store that may forward on its lower bank with a copy beside it.
  function automatic logic [SLICE_W-1:0] replay_bank(csl_bank_map_e map, va_t va, logic odd,
                                                     logic nfs);
    return home_bank(Cfg, map, va) | SLICE_W'(pairs_replicated(Cfg, map) && odd && nfs);
  endfunction

  // Store parts written into both STB1s of their pair
  function automatic logic pair_part(csl_bank_map_e map, logic nfs);
    return pairs_replicated(Cfg, map) && !nfs;
  endfunction

  // Keep the lowest set bit, with a prefix OR of logarithmic depth
  function automatic find_t lowest(find_t vector);
    find_t lower;
    lower = vector << 1;
    for (int unsigned shift = 1; shift < FindW; shift = shift * 2) begin
      lower = lower | (lower << shift);
    end
    return vector & ~lower;
  endfunction

  // Keep the oldest request: the lowest at or above the head, else the lowest
  function automatic find_t oldest(find_t request, find_t above);
    return (|(request & above)) ? lowest(request & above) : lowest(request);
  endfunction

  // Encode a one-hot member of a group
  function automatic logic [GroupW-1:0] encode(group_t onehot);
    logic [GroupW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < GroupParts; i++) begin
      index = index | ({GroupW{onehot[i]}} & GroupW'(i));
    end
    return index;
  endfunction

  logic [SLICES-1:0] found;
  logic [SLICES-1:0][SQ_IDX_W-1:0] picked_entry;
  logic [SLICES-1:0] picked_part;
  logic [SLICES-1:0] picked_removed;
  logic [SLICES-1:0][Width-1:0] picked;
  logic [SLICES-1:0] pair_pick;
  logic [SLICES-1:0] free;
  logic [SLICES-1:0] sent;
  logic [SLICES-1:0] copy;
  logic [SLICES-1:0] load;

  // Spread the entry flags over the parts
  logic [Width-1:0] part_above;
  logic [Width-1:0] part_removed;
  logic [Maps-1:0][Width-1:0] part_pair;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      for (int unsigned piece = 0; piece < Parts; piece++) begin
        part_above[index*Parts+piece]   = head_above_i[index];
        part_removed[index*Parts+piece] = removed_i[index];
        for (int unsigned map = 0; map < Maps; map++) begin
          part_pair[map][index*Parts+piece] = pair_part(csl_bank_map_e'(map), nfs_i[index]);
        end
      end
    end
  end

  // Keep the map of the group picks. The picks of the cycle after a map change were made under
  // the old map, so no offer is loaded from them.
  csl_bank_map_e pick_map_q;
  logic stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_map_q <= MAP_FULL;
    end else begin
      pick_map_q <= bank_map_i;
    end
  end

  assign stale = pick_map_q != bank_map_i;

  for (genvar bank = 0; bank < SLICES; bank++) begin : g_pick
    logic [Maps-1:0][Width-1:0] ready;
    find_t candidate;
    find_t candidate_above;
    find_t candidate_pair;
    find_t candidate_removed;
    find_t winner;
    group_t [Groups-1:0] chosen;
    logic [Groups-1:0][SQ_IDX_W:0] chosen_index;

    // Select the parts that this bank replays under each map
    always_comb begin
      for (int unsigned map = 0; map < Maps; map++) begin
        for (int unsigned index = 0; index < Depth; index++) begin
          for (int unsigned piece = 0; piece < Parts; piece++) begin
            ready[map][index*Parts+piece] = due_i[index*Parts+piece] &&
                (replay_bank(csl_bank_map_e'(map), va_i[index][piece], index[0], nfs_i[index]) ==
                 SLICE_W'(bank));
          end
        end
      end
    end

    for (genvar group = 0; group < Groups; group++) begin : g_group
      group_t [Maps-1:0] request;
      group_t [Maps-1:0] pair;
      group_t [Maps-1:0] map_first;
      group_t [Maps-1:0] map_second;
      logic [Maps-1:0] map_first_above;
      logic [Maps-1:0] map_second_above;
      logic [Maps-1:0] map_first_pair;
      logic [Maps-1:0] map_second_pair;
      group_t above;
      group_t due;
      group_t removed;
      group_t first;
      group_t second;
      group_t first_q;
      group_t second_q;
      logic first_above_q;
      logic second_above_q;
      logic first_pair_q;
      logic second_pair_q;
      logic first_live;
      logic second_live;

      for (genvar member = 0; member < GroupParts; member++) begin : g_member
        if (group * GroupParts + member < Width) begin : g_live
          for (genvar map = 0; map < Maps; map++) begin : g_map
            assign request[map][member] = ready[map][group*GroupParts+member];
            assign pair[map][member]    = part_pair[map][group*GroupParts+member];
          end
          assign above[member]   = part_above[group*GroupParts+member];
          assign due[member]     = due_i[group*GroupParts+member];
          assign removed[member] = part_removed[group*GroupParts+member];
        end else begin : g_pad
          for (genvar map = 0; map < Maps; map++) begin : g_map
            assign request[map][member] = 1'b0;
            assign pair[map][member]    = 1'b0;
          end
          assign above[member]   = 1'b0;
          assign due[member]     = 1'b0;
          assign removed[member] = 1'b0;
        end
      end

      // Find the two oldest parts of the group under each map. The second
      // stands in when the first was sent in the cycle of the pick, so the
      // group offers its next part at once.
      for (genvar map = 0; map < Maps; map++) begin : g_map
        assign map_first[map] = group_t'(oldest(find_t'(request[map]), find_t'(above)));
        assign map_second[map] = group_t'(oldest(
            find_t'(request[map] & ~map_first[map]), find_t'(above)
        ));
        assign map_first_above[map] = |(map_first[map] & above);
        assign map_second_above[map] = |(map_second[map] & above);
        assign map_first_pair[map] = |(map_first[map] & pair[map]);
        assign map_second_pair[map] = |(map_second[map] & pair[map]);
      end

      // Register the picks of the map in force, which arrives late
      assign first  = map_first[bank_map_i];
      assign second = map_second[bank_map_i];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          first_q  <= '0;
          second_q <= '0;
        end else begin
          first_q  <= first;
          second_q <= second;
        end
      end

      always_ff @(posedge clk_i) begin
        first_above_q  <= map_first_above[bank_map_i];
        second_above_q <= map_second_above[bank_map_i];
        first_pair_q   <= map_first_pair[bank_map_i];
        second_pair_q  <= map_second_pair[bank_map_i];
      end

      // Offer a registered part only while it is still due
      assign first_live = |(first_q & due);
      assign second_live = |(second_q & due);
      assign chosen[group] = first_live ? first_q : (second_live ? second_q : '0);
      assign chosen_index[group] = (SQ_IDX_W + 1)'(group * GroupParts) | (SQ_IDX_W + 1)'(encode(
          chosen[group]
      ));

      assign candidate[group] = first_live || second_live;
      assign candidate_above[group] = first_live ? first_above_q : second_above_q;
      assign candidate_pair[group] = first_live ? first_pair_q : second_pair_q;
      assign candidate_removed[group] = |(chosen[group] & removed);
    end

    if (FindW > Groups) begin : g_find_pad
      assign candidate[FindW-1:Groups] = '0;
      assign candidate_above[FindW-1:Groups] = '0;
      assign candidate_pair[FindW-1:Groups] = '0;
      assign candidate_removed[FindW-1:Groups] = '0;
    end

    // Take the oldest candidate over the groups
    assign winner = oldest(candidate, candidate & candidate_above);
    assign found[bank] = (|candidate) && !stale;

    always_comb begin
      logic [SQ_IDX_W:0] index;
      index = '0;
      picked[bank] = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        index = index | ({(SQ_IDX_W + 1) {winner[group]}} & chosen_index[group]);
        for (int unsigned member = 0; member < GroupParts; member++) begin
          if (group * GroupParts + member < Width) begin
            picked[bank][group*GroupParts+member] = winner[group] && chosen[group][member];
          end
        end
      end
      picked_entry[bank] = index[SQ_IDX_W:1];
      picked_part[bank]  = index[0];
    end

    assign picked_removed[bank] = |(winner & candidate_removed);
    assign pair_pick[bank] = found[bank] && |(winner & candidate_pair);
    assign free[bank] = !replay_valid_o[bank] || replay_ready_i[bank];
  end

  // Offer a pair part on both ports of the pair at once, and hold the upper port back from its
  // own parts while one waits for it
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_offer
    localparam int unsigned Lower = bank & ~1;
    localparam int unsigned Upper = bank | 1;
    localparam logic IsUpper = (bank % 2) == 1;

    if (IsUpper) begin : g_upper
      assign sent[bank] = found[bank] && !hold_i && free[bank] && !pair_pick[Lower];
      assign copy[bank] = sent[Lower] && pair_pick[Lower];
    end else begin : g_lower
      assign sent[bank] = found[bank] && !hold_i && free[bank] && (!pair_pick[bank] || free[Upper]);
      assign copy[bank] = 1'b0;
    end
    assign load[bank] = sent[bank] || copy[bank];
  end

  always_comb begin
    sent_o = '0;
    for (int unsigned bank = 0; bank < SLICES; bank++) begin
      sent_o = sent_o | ({Width{sent[bank]}} & picked[bank]);
    end
  end

  // Hold the pick of each offer and read the part from its entry while it is
  // offered. The entry does not change while its part waits for the bank, and
  // the read then lies after the pick register, not behind the pick.
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_bank
    localparam int unsigned Source = bank ^ 1;
    logic [SQ_IDX_W-1:0] held_q;
    logic held_part_q;
    logic held_copy_q;
    logic [SQ_IDX_W-1:0] taken;
    logic taken_part;
    logic taken_removed;

    // Take the lower bank's pick for a pair copy
    always_comb begin
      taken = picked_entry[bank];
      taken_part = picked_part[bank];
      taken_removed = picked_removed[bank];
      if (copy[bank]) begin
        taken = picked_entry[Source];
        taken_part = picked_part[Source];
        taken_removed = picked_removed[Source];
      end
    end

    // Hold the offered replay until the bank takes it or a flush removes it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replay_valid_o[bank] <= 1'b0;
      end else if (load[bank]) begin
        replay_valid_o[bank] <= !taken_removed;
      end else if (replay_ready_i[bank] || removed_i[held_q]) begin
        replay_valid_o[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load[bank]) begin
        held_q <= taken;
        held_part_q <= taken_part;
        held_copy_q <= copy[bank];
      end
    end

    // Read the held part
    always_comb begin
      replay_uop_o[bank] = '0;
      replay_uop_o[bank].kind = UOP_STORE;
      replay_uop_o[bank].size = size_i[held_q];
      replay_uop_o[bank].lq_id = lq_id_i[held_q];
      replay_uop_o[bank].sq_id = {wrap_i[held_q], held_q};
      replay_uop_o[bank].va = va_i[held_q][held_part_q];
      replay_uop_o[bank].mask = mask_i[held_q][held_part_q];
      replay_uop_o[bank].data = data_i[held_q][held_part_q];
      replay_uop_o[bank].split = split_i[held_q];
      replay_uop_o[bank].part = held_part_q;
      replay_uop_o[bank].skip_stb1 = skip_i[held_q];
      replay_uop_o[bank].nfs = nfs_i[held_q];
      replay_uop_o[bank].pair_copy = held_copy_q;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Offer only parts that are due, each from one bank
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_o & ~due_i) == '0);
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (picked[bank] & (picked[bank] - Width'(1))) == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        found[bank] |-> (picked[bank] != '0) && (picked_entry[bank] < SQ_IDX_W'(Depth)));

    // Hold a replay until the bank takes it, unless a flush removes it
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        replay_valid_o[bank] && !replay_ready_i[bank] && !(|removed_i) |=>
        replay_valid_o[bank] && $stable(
        replay_uop_o[bank]
    ));

    // Offer each store to its own bank, and a pair copy to the upper bank of the pair
    assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o[bank] |-> replay_bank(
        bank_map_i, replay_uop_o[bank].va, replay_uop_o[bank].sq_id[0], replay_uop_o[bank].nfs
    ) == (replay_uop_o[bank].pair_copy ? SLICE_W'(bank & ~1) : SLICE_W'(bank)));
  end

  // Pick the oldest part of the bank among those that were due in the cycle
  // before, the cycle in which the group picks were made
  logic [Width-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= due_i;
    end
  end

  for (genvar bank = 0; bank < SLICES; bank++) begin : g_order_assert
    logic passed_over;

    always_comb begin
      int unsigned pick;
      logic pick_above;
      pick = 0;
      for (int unsigned index = 0; index < Width; index++) begin
        if (picked[bank][index]) pick = index;
      end
      pick_above  = part_above[pick];
      passed_over = 1'b0;
      for (int unsigned index = 0; index < Width; index++) begin
        if (g_pick[bank].ready[bank_map_i][index] && due_q[index] && (index != pick) &&
            ((part_above[index] && !pick_above) ||
             ((part_above[index] == pick_above) && (index < pick)))) begin
          passed_over = 1'b1;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) found[bank] |-> !passed_over)
    else $error("bank %0d replay pick passes over an older waiting part", bank);
  end

  // Offer a pair copy beside its store until the pair takes both in one slot
  for (genvar bank = 1; bank < SLICES; bank += 2) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        replay_valid_o[bank] && replay_uop_o[bank].pair_copy |->
        replay_valid_o[bank-1] && pair_part(
        bank_map_i, replay_uop_o[bank-1].nfs
    ) && (replay_uop_o[bank-1].sq_id == replay_uop_o[bank].sq_id) &&
        (replay_uop_o[bank-1].part == replay_uop_o[bank].part) &&
        (replay_ready_i[bank-1] == replay_ready_i[bank]))
    else $error("pair copy offered without its store or taken in another slot");
    assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o[bank-1] && pair_part(
        bank_map_i, replay_uop_o[bank-1].nfs
    ) |-> replay_valid_o[bank] && replay_uop_o[bank].pair_copy)
    else $error("pair store offered without its copy");
  end

  initial begin
    assert (GroupParts % Parts == 0);
  end
`endif

endmodule
