// STB2 store replay

module csl_stb2_replay
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned PickW = $clog2(Depth * Parts)
) (
    input logic clk_i,
    input logic rst_ni,

    // Parts whose walk has ended without a fault
    input logic [Depth*Parts-1:0] due_i,
    input logic [   SQ_IDX_W-1:0] head_index_i,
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

  // Bank that replays a store part
  function automatic logic [SLICE_W-1:0] replay_bank(va_t va, logic odd);
    return home_bank(Cfg, bank_map_i, va) | SLICE_W'(pairs_replicated(Cfg, bank_map_i) && odd);
  endfunction

  for (genvar bank = 0; bank < SLICES; bank++) begin : g_bank
    logic [Depth*Parts-1:0] ready;
    logic found;
    logic [PickW-1:0] pick;
    logic [SQ_IDX_W-1:0] entry;
    logic part;
    logic [SQ_IDX_W-1:0] held_q;

    // Select the parts that belong to this bank. A replicated pair serves even SQ indices on its
    // lower bank and odd ones on its upper bank.
    always_comb begin
      for (int unsigned index = 0; index < Depth; index++) begin
        for (int unsigned piece = 0; piece < Parts; piece++) begin
          ready[index*Parts+piece] = due_i[index*Parts+piece] &&
              (replay_bank(va_i[index][piece], index[0]) == SLICE_W'(bank));
        end
      end
    end

    // Take the oldest part
    csl_stb2_find #(
        .Width   (Depth * Parts),
        .Backward(1'b0)
    ) u_find (
        .req_i  (ready),
        .start_i(PickW'({head_index_i, 1'b0})),
        .found_o(found),
        .index_o(pick)
    );

    assign entry = SQ_IDX_W'(pick >> 1);
    assign part = pick[0];
    assign sent_o[bank] = found && !hold_i && (!replay_valid_o[bank] || replay_ready_i[bank]);
    assign sent_pick_o[bank] = pick;

    // Hold the offered replay until the bank takes it or a flush removes it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        replay_valid_o[bank] <= 1'b0;
      end else if (sent_o[bank]) begin
        replay_valid_o[bank] <= !removed_i[entry];
      end else if (replay_ready_i[bank] || removed_i[held_q]) begin
        replay_valid_o[bank] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (sent_o[bank]) begin
        held_q <= entry;
        replay_uop_o[bank].kind <= UOP_STORE;
        replay_uop_o[bank].size <= size_i[entry];
        replay_uop_o[bank].is_unsigned <= 1'b0;
        replay_uop_o[bank].lq_id <= lq_id_i[entry];
        replay_uop_o[bank].sq_id <= {wrap_i[entry], entry};
        replay_uop_o[bank].va <= va_i[entry][part];
        replay_uop_o[bank].mask <= mask_i[entry][part];
        replay_uop_o[bank].data <= data_i[entry][part];
        replay_uop_o[bank].split <= split_i[entry];
        replay_uop_o[bank].part <= part;
        replay_uop_o[bank].skip_stb1 <= skip_i[entry];
        replay_uop_o[bank].nfs <= nfs_i[entry];
        replay_uop_o[bank].agu_fault <= 1'b0;
        replay_uop_o[bank].pair_copy <= 1'b0;
      end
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

    // Offer each store to its own bank
    assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_o[bank] |-> replay_bank(
        replay_uop_o[bank].va, replay_uop_o[bank].sq_id[0]
    ) == SLICE_W'(bank));

    // Offer only parts that are due
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sent_o[bank] |-> due_i[sent_pick_o[bank]]);
  end
`endif

endmodule
