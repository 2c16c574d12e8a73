// STB2 store completion

module csl_stb2_complete
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned Banks = SLICES,
    localparam int unsigned FindW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Stores in E3
    input logic   [Banks-1:0] store_valid_i,
    input logic   [Banks-1:0] store_resolves_i,
    input logic   [Banks-1:0] store_split_i,
    input logic   [Banks-1:0] store_part_i,
    input sq_id_t [Banks-1:0] store_sq_id_i,

    // Entries
    input logic    [   Depth-1:0] valid_i,
    input logic    [   Depth-1:0] wrap_i,
    input logic    [   Depth-1:0] pending_i,
    input logic    [   Parts-1:0] resolved_i    [Depth],
    input logic    [SQ_IDX_W-1:0] head_index_i,
    input logic    [   Depth-1:0] head_above_i,
    input logic    [   Depth-1:0] flush_beyond_i,
    input rob_id_t                rob_i         [Depth],
    input logic    [   Depth-1:0] exc_i,
    input logic    [   Depth-1:0] exc_part_i,
    input logic    [ CAUSE_W-1:0] cause_i       [Depth],
    input va_t                    va_i          [Depth][Parts],

    // Completions that an E3 slot carries, and the pending one taken
    output logic [Depth-1:0] direct_entry_o,
    output logic             pending_take_o,
    output logic [Depth-1:0] pending_pick_o,

    input logic   flush_valid_i,
    input sq_id_t flush_sq_id_i,

    output csl_complete_slot_t [Banks-1:0] complete_o
);

  function automatic logic flushed(sq_id_t id);
    return flush_valid_i && !sq_entry_older(id, flush_sq_id_i);
  endfunction

  logic [Banks-1:0][SQ_IDX_W-1:0] store_index;
  logic [Banks-1:0] direct;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_index
    assign store_index[bank] = store_sq_id_i[bank][SQ_IDX_W-1:0];
  end

  // Complete in the next cycle once the other part has resolved
  always_comb begin
    direct_entry_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic other_done;
      logic other_now;
      other_done = !store_split_i[bank] || resolved_i[store_index[bank]][!store_part_i[bank]];
      other_now  = 1'b0;
      for (int unsigned peer = 0; peer < Banks; peer++) begin
        if ((peer != bank) && store_valid_i[peer] && store_resolves_i[peer] &&
            (store_index[peer] == store_index[bank]) &&
            (store_part_i[peer] != store_part_i[bank])) begin
          other_now = 1'b1;
        end
      end
      direct[bank] = store_valid_i[bank] && store_resolves_i[bank] &&
          valid_i[store_index[bank]] && (other_done || (other_now && store_part_i[bank]));
      if (direct[bank]) direct_entry_o[store_index[bank]] = 1'b1;
    end
  end

  // Send stores resolved by a failed walk through a free slot, oldest first
  logic pending_found;
  logic [FindW-1:0] pending_index;

  csl_stb2_find #(
      .Width   (Depth),
      .Backward(1'b0),
      .Above   (1'b1)
  ) u_pending_find (
      .req_i  (pending_i),
      .start_i(FindW'(head_index_i)),
      .above_i(head_above_i),
      .found_o(pending_found),
      .pick_o (pending_pick_o),
      .index_o(pending_index)
  );

  // Judge the flush and the wrap bit of the pick through its one-hot vector.
  // The flush comes late, and a read through the encoded index followed by an
  // id compare does not fit behind the find.
  logic pending_flushed;
  logic pending_wrap;

  assign pending_flushed = |(pending_pick_o & flush_beyond_i);
  assign pending_wrap = |(pending_pick_o & wrap_i);

  logic   [Banks-1:0] complete_valid_q;
  sq_id_t [Banks-1:0] complete_id_q;
  logic   [Banks-1:0] complete_valid_d;
  sq_id_t [Banks-1:0] complete_id_d;

  always_comb begin
    sq_id_t pending_id;
    pending_id = {pending_wrap, SQ_IDX_W'(pending_index)};
    pending_take_o = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      complete_valid_d[bank] = direct[bank] && !flushed(store_sq_id_i[bank]);
      complete_id_d[bank] = direct[bank] ? store_sq_id_i[bank] : pending_id;
    end

    // Give the pending pick the first slot without a direct completion. Its id
    // is already in every such slot, so the id stays off this chain.
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (!direct[bank] && pending_found && !pending_take_o) begin
        pending_take_o = 1'b1;
        complete_valid_d[bank] = !pending_flushed;
      end
    end
  end

  // Hold completions two more cycles, so that the LQ ordering search of a
  // store has raised its redispatch before the core can commit a younger
  // load. The entry is read in the first hold cycle, and the flush is
  // compared with registered identifiers in both.
  logic [Banks-1:0] hold_valid_q;
  sq_id_t [Banks-1:0] hold_id_q;
  csl_complete_slot_t [Banks-1:0] hold_q;
  csl_complete_slot_t [Banks-1:0] hold_d;
  csl_complete_slot_t [Banks-1:0] complete_q;
  va_t fault_va[Depth];

  // Select the faulting part of every entry once for all read ports
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      fault_va[entry] = va_i[entry][exc_part_i[entry]];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [SQ_IDX_W-1:0] entry;
      entry = complete_id_q[bank][SQ_IDX_W-1:0];
      hold_d[bank].valid = 1'b0;
      hold_d[bank].rob_id = rob_i[entry];
      hold_d[bank].exception = exc_i[entry];
      hold_d[bank].cause = exc_i[entry] ? cause_i[entry] : '0;
      hold_d[bank].tval = fault_va[entry];
      hold_d[bank].value = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_valid_q <= '0;
      hold_valid_q <= '0;
      complete_q <= '0;
    end else begin
      complete_valid_q <= complete_valid_d;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        hold_valid_q[bank] <= complete_valid_q[bank] && !flushed(complete_id_q[bank]);
        complete_q[bank] <= hold_q[bank];
        complete_q[bank].valid <= hold_valid_q[bank] && !flushed(hold_id_q[bank]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    complete_id_q <= complete_id_d;
    hold_id_q <= complete_id_q;
    hold_q <= hold_d;
  end

  assign complete_o = complete_q;

  // Assertions

`ifndef SYNTHESIS
  sq_id_t pending_id_check;
  logic   pending_flushed_check;

  assign pending_id_check = {wrap_i[pending_index], SQ_IDX_W'(pending_index)};
  assign pending_flushed_check = flush_valid_i && !sq_entry_older(pending_id_check, flush_sq_id_i);

  // A completion names a live entry
  for (genvar bank = 0; bank < Banks; bank++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        complete_valid_q[bank] |-> valid_i[complete_id_q[bank][SQ_IDX_W-1:0]] &&
        (wrap_i[complete_id_q[bank][SQ_IDX_W-1:0]] == complete_id_q[bank][SQ_ID_W-1]));
  end

  // At most one pending completion a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_take_o |-> pending_found);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pending_pick_o));

  // The one-hot judgement of the pick agrees with its identifier
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_found |-> (pending_pick_o[pending_index] && (pending_wrap == wrap_i[pending_index]) &&
      (pending_flushed == pending_flushed_check)));
`endif

endmodule
