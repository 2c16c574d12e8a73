// STB2 store replay

module csl_stb2_replay
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned PickW = $clog2(Depth * Parts),
    localparam int unsigned Maps = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Parts whose walk has ended without a fault
    input logic [Depth*Parts-1:0] due_i,
    input logic [   SQ_IDX_W-1:0] head_index_i,
    input logic [      Depth-1:0] head_above_i,
    input logic [      Depth-1:0] removed_i,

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
    output logic [SLICES-1:0]            sent_o,
    output logic [SLICES-1:0][PickW-1:0] sent_pick_o,

    // Bank map in force, and no new offer while held
    input csl_bank_map_e bank_map_i,
    input logic          hold_i
);

  // Bank that replays a store part. A replicated pair serves even SQ indices on its lower bank and
  // odd ones on its upper bank, and a store that may forward on its lower bank with a copy beside it.
  function automatic logic [SLICE_W-1:0] replay_bank(csl_bank_map_e map, va_t va, logic odd,
                                                     logic nfs);
    return home_bank(Cfg, map, va) | SLICE_W'(pairs_replicated(Cfg, map) && odd && nfs);
  endfunction

  // Store parts written into both STB1s of their pair
  function automatic logic pair_part(logic nfs);
    return pairs_replicated(Cfg, bank_map_i) && !nfs;
  endfunction

  logic [SLICES-1:0] found_any;
  logic [SLICES-1:0][PickW-1:0] picked;
  logic [SLICES-1:0][SQ_IDX_W-1:0] picked_entry;
  logic [SLICES-1:0] picked_part;
  logic [SLICES-1:0] picked_removed;
  logic [SLICES-1:0] pair_pick;
  logic [SLICES-1:0] free;
  logic [SLICES-1:0] copy;
  logic [SLICES-1:0] load;

  // Parts at and above the head, both parts of an entry alike
  logic [Depth*Parts-1:0] part_above;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      for (int unsigned piece = 0; piece < Parts; piece++) begin
        part_above[index*Parts+piece] = head_above_i[index];
      end
    end
  end

  for (genvar bank = 0; bank < SLICES; bank++) begin : g_pick
    logic [Maps-1:0][Depth*Parts-1:0] ready;
    logic [Maps-1:0] map_found;
    logic [Maps-1:0][PickW-1:0] map_pick;
    logic found;
    logic [PickW-1:0] pick;
    logic [SQ_IDX_W-1:0] entry;
    logic part;

    // Select the parts that belong to this bank under each map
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

    // Take the oldest part under each map, then keep the pick of the map in
    // force. Picking under both maps keeps bank_map_i off the wide find.
    for (genvar map = 0; map < Maps; map++) begin : g_map
      csl_stb2_find #(
          .Width   (Depth * Parts),
          .Backward(1'b0),
          .Above   (1'b1)
      ) u_find (
          .req_i  (ready[map]),
          .start_i(PickW'({head_index_i, 1'b0})),
          .above_i(part_above),
          .found_o(map_found[map]),
          .index_o(map_pick[map])
      );
    end

    assign found = map_found[bank_map_i];
    assign pick = map_pick[bank_map_i];

    assign entry = SQ_IDX_W'(pick >> 1);
    assign part = pick[0];
    assign found_any[bank] = found;
    assign picked[bank] = pick;
    assign picked_entry[bank] = entry;
    assign picked_part[bank] = part;
    assign picked_removed[bank] = removed_i[entry];
    assign pair_pick[bank] = found && pair_part(nfs_i[entry]);
    assign free[bank] = !replay_valid_o[bank] || replay_ready_i[bank];
  end

  // Offer a pair part on both ports of the pair at once, and hold the upper port back from its
  // own parts while one waits for it
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_offer
    localparam int unsigned Lower = bank & ~1;
    localparam int unsigned Upper = bank | 1;
    localparam logic IsUpper = (bank % 2) == 1;

    if (IsUpper) begin : g_upper
      assign sent_o[bank] = found_any[bank] && !hold_i && free[bank] && !pair_pick[Lower];
      assign copy[bank]   = sent_o[Lower] && pair_pick[Lower];
    end else begin : g_lower
      assign sent_o[bank] = found_any[bank] && !hold_i && free[bank] &&
          (!pair_pick[bank] || free[Upper]);
      assign copy[bank] = 1'b0;
    end
    assign sent_pick_o[bank] = picked[bank];
    assign load[bank] = sent_o[bank] || copy[bank];
  end

  // Hold the pick of each offer and read the part from its entry while it is
  // offered. The entry does not change while its part waits for the bank, and
  // the read then lies after the pick register, not behind the wide find.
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
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_assert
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

    // Offer only parts that are due
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sent_o[bank] |-> due_i[sent_pick_o[bank]]);
  end

  // Offer a pair copy beside its store until the pair takes both in one slot
  for (genvar bank = 1; bank < SLICES; bank += 2) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        replay_valid_o[bank] && replay_uop_o[bank].pair_copy |->
        replay_valid_o[bank-1] && pair_part(
        replay_uop_o[bank-1].nfs
    ) && (replay_uop_o[bank-1].sq_id == replay_uop_o[bank].sq_id) &&
        (replay_uop_o[bank-1].part == replay_uop_o[bank].part) &&
        (replay_ready_i[bank-1] == replay_ready_i[bank]))
    else $error("pair copy offered without its store or taken in another slot");
    assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o[bank-1] && pair_part(
        replay_uop_o[bank-1].nfs
    ) |-> replay_valid_o[bank] && replay_uop_o[bank].pair_copy)
    else $error("pair store offered without its copy");
  end
`endif

endmodule
