// Cassiar-LSU load queue completion slots

module csl_lq_complete
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input  logic               [Entries-1:0] pending_i,
    input  csl_complete_slot_t [Entries-1:0] info_i,
    input  lq_id_t             [Entries-1:0] lq_id_i,
    input  logic                             flush_valid_i,
    input  lq_id_t                           flush_lq_id_i,
    output csl_complete_slot_t [ SLICES-1:0] complete_o,
    output logic               [Entries-1:0] sent_o
);

  localparam int unsigned GroupSize = Entries / SLICES;

  // Entry i completes on slot i mod SLICES
  for (genvar k = 0; k < SLICES; k++) begin : g_slot
    logic [GroupSize-1:0] pending;
    logic [GroupSize-1:0] first;
    csl_complete_slot_t info;
    lq_id_t id;
    logic flushed;

    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign pending[j] = pending_i[j*SLICES+k];
    end

    assign first = pending & (~pending + GroupSize'(1));

    always_comb begin
      info = '0;
      id   = '0;
      for (int j = 0; j < GroupSize; j++) begin
        info = info | (info_i[j*SLICES+k] & {$bits(csl_complete_slot_t) {first[j]}});
        id   = id | (lq_id_i[j*SLICES+k] & {LQ_ID_W{first[j]}});
      end
    end

    // Drop a completion that the flush of this cycle removes
    assign flushed = flush_valid_i && !lq_older(id, flush_lq_id_i);

    always_comb begin
      complete_o[k] = info;
      complete_o[k].valid = |pending && !flushed;
    end

    for (genvar j = 0; j < GroupSize; j++) begin : g_sent
      assign sent_o[j*SLICES+k] = first[j] && !flushed;
    end
  end

  // Require whole groups
  if (Entries % SLICES != 0) begin : g_check_groups
    $error("lq_entries must be a multiple of the slice count");
  end

  // Assertions

`ifndef SYNTHESIS
  always_comb begin
    int unsigned slots;
    slots = 0;
    for (int k = 0; k < SLICES; k++) begin
      slots += int'(complete_o[k].valid);
    end
    a_sent_per_slot : assert ($countones(sent_o) == slots);
    a_sent_pending : assert ((sent_o & ~pending_i) == '0);
  end
`endif

endmodule
