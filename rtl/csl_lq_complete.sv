// Cassiar-LSU load queue completion slots

module csl_lq_complete
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic               [ SLICES-1:0] fast_armed_i,
    input  logic               [ SLICES-1:0] fast_valid_i,
    input  csl_complete_slot_t [ SLICES-1:0] fast_i,
    input  logic               [Entries-1:0] pending_i,
    input  csl_complete_slot_t [Entries-1:0] info_i,
    input  logic               [Entries-1:0] flushed_i,
    output csl_complete_slot_t [ SLICES-1:0] complete_o,
    output logic               [Entries-1:0] sent_o
);

  localparam int unsigned GroupSize = Entries / SLICES;
  localparam int unsigned SlotW = $clog2(SLICES);

  logic [SLICES-1:0] group_kept;
  csl_complete_slot_t [SLICES-1:0] group_info;
  logic [SLICES-1:0][GroupSize-1:0] group_first;
  logic [SLICES-1:0] pick_valid_q;
  logic [SLICES-1:0][GroupSize-1:0] pick_first_q;
  csl_complete_slot_t [SLICES-1:0] pick_info_q;
  logic [SLICES-1:0] placed;
  logic [SLICES-1:0][SlotW-1:0] placed_slot;

  // Pick the lowest pending entry of each group a cycle ahead, entry i in
  // group i mod SLICES. The entry that the pick register sends in this cycle
  // is left out, and a pick that the flush of this cycle removes is dropped.
  for (genvar k = 0; k < SLICES; k++) begin : g_group
    logic [GroupSize-1:0] pending;
    logic [GroupSize-1:0] flushed;
    logic [GroupSize-1:0] waiting;

    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign pending[j] = pending_i[j*SLICES+k];
      assign flushed[j] = flushed_i[j*SLICES+k];
    end

    assign waiting = pending & ~(pick_first_q[k] &{GroupSize{placed[k]}});
    assign group_first[k] = waiting & (~waiting + GroupSize'(1));

    always_comb begin
      group_info[k] = '0;
      for (int j = 0; j < GroupSize; j++) begin
        group_info[k] = group_info[k] |
            (info_i[j*SLICES+k] & {$bits(csl_complete_slot_t) {group_first[k][j]}});
      end
    end

    assign group_kept[k] = (|waiting) && !(|(group_first[k] & flushed));
  end

  // Register the picks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= '0;
      pick_first_q <= '0;
    end else begin
      pick_valid_q <= group_kept;
      pick_first_q <= group_first;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_info_q <= group_info;
  end

  // Place the registered picks on the slots that no armed check holds. A slot
  // held for a check that does not pass stays empty, which keeps the check
  // result off the placement.
  always_comb begin
    logic [SLICES-1:0] used;
    used = fast_armed_i;
    placed = '0;
    placed_slot = '0;
    for (int k = 0; k < SLICES; k++) begin
      for (int slot = 0; slot < SLICES; slot++) begin
        if (pick_valid_q[k] && !placed[k] && !used[slot]) begin
          placed[k] = 1'b1;
          placed_slot[k] = SlotW'(slot);
          used[slot] = 1'b1;
        end
      end
    end
  end

  // Fill the slots. The flush of this cycle is not looked at, because a
  // completion that it removes is void at the port, and the entry is gone in
  // the next cycle.
  always_comb begin
    for (int slot = 0; slot < SLICES; slot++) begin
      complete_o[slot] = '0;
      if (fast_armed_i[slot]) begin
        complete_o[slot] = fast_i[slot];
        complete_o[slot].valid = fast_valid_i[slot];
      end
      for (int k = 0; k < SLICES; k++) begin
        if (placed[k] && (placed_slot[k] == SlotW'(slot))) begin
          complete_o[slot] = pick_info_q[k];
        end
      end
    end
  end

  for (genvar k = 0; k < SLICES; k++) begin : g_sent
    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign sent_o[j*SLICES+k] = pick_first_q[k][j] && placed[k];
    end
  end

  // Require whole groups
  if (Entries % SLICES != 0) begin : g_check_groups
    $error("lq_entries must be a multiple of the slice count");
  end

  // Assertions

`ifndef SYNTHESIS
  logic [SLICES-1:0] slot_valid;

  for (genvar k = 0; k < SLICES; k++) begin : g_slot_valid
    assign slot_valid[k] = complete_o[k].valid;
  end

  // Every placed completion and every passing check fills one slot of its own
  a_sent_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(sent_o) == $countones(placed));

  a_kept_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      placed
  ) + $countones(
      fast_valid_i
  ) == $countones(
      slot_valid
  ));

  a_fast_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fast_valid_i & ~fast_armed_i) == '0);

  // A registered pick still names a pending entry, with the completion the entry shows now
  for (genvar k = 0; k < SLICES; k++) begin : g_pick_check
    csl_complete_slot_t shown;

    always_comb begin
      shown = '0;
      for (int j = 0; j < GroupSize; j++) begin
        shown = shown | (info_i[j*SLICES+k] & {$bits(csl_complete_slot_t) {pick_first_q[k][j]}});
      end
    end

    a_pick_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q[k] |-> $onehot(
        pick_first_q[k]
    ));

    a_pick_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q[k] |-> shown == pick_info_q[k]);
  end

  a_sent_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_o & ~pending_i) == '0);
`endif

endmodule
