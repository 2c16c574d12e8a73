// Cassiar-LSU load queue replay picker

module csl_lq_replay
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter csl_cfg_t    Cfg  = CslCfgDefault,
    parameter int unsigned Bank = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry views
    input logic              [      LQ_IDX_W-1:0]                            head_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0]              ready_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0]              woken_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0][SLICE_W-1:0] bank_i,
    input logic              [Cfg.lq_entries-1:0]                            return_i,
    input lq_replay_source_t [Cfg.lq_entries-1:0]                            source_i,
    input logic                                                              flush_valid_i,
    input lq_id_t                                                            flush_lq_id_i,
    input csl_bank_map_e                                                     bank_map_i,
    input logic                                                              hide_i,

    // Offer to the bank
    output logic                          valid_o,
    output csl_uop_t                      uop_o,
    output logic                          wake_o,
    input  logic                          taken_i,
    output logic     [Cfg.lq_entries-1:0] grant_o,
    output logic                          part_o,
    output logic                          return_o
);

  localparam int unsigned Entries = Cfg.lq_entries;

  // Offer register
  logic offer_valid_q;
  logic [Entries-1:0] offer_entry_q;
  logic offer_part_q;
  logic offer_return_q;
  logic offer_wake_q;
  lq_id_t offer_id_q;
  csl_uop_t offer_uop_q;

  // Pick stage
  logic [Entries-1:0] part0_request;
  logic [Entries-1:0] part1_request;
  logic [Entries-1:0] return_request;
  logic [Entries-1:0] woken_request;
  logic [Entries-1:0] other_request;
  logic [Entries-1:0] request;
  logic [Entries-1:0] woken_part1;
  logic [Entries-1:0] other_part1;
  logic [Entries-1:0] other_return;
  logic pick_valid;
  logic [Entries-1:0] pick_grant;
  logic pick_wake;
  logic pick_part;
  logic pick_return;
  lq_replay_source_t pick_source;
  logic [XLEN-1:0] extended;
  csl_uop_t pick_uop;
  logic pick_better;
  logic load_pick;

  // Offer stage
  logic still_requested;
  logic flushed;

  // Sort requests of this bank, leaving out the part on offer
  for (genvar i = 0; i < Entries; i++) begin : g_request
    logic offered;
    logic part0;
    logic part1;
    logic ret;
    logic [SLICE_W-1:0] spread;
    logic [LQ_PARTS-1:0][SLICE_W-1:0] target;

    // Send even entries to the lower bank of a replicated pair and odd ones to the upper bank
    assign spread = pairs_replicated(Cfg, bank_map_i) ? SLICE_W'(i % 2) : '0;
    assign target[0] = bank_i[i][0] | spread;
    assign target[1] = bank_i[i][1] | spread;

    assign part0_request[i] = ready_i[i][0] && (target[0] == SLICE_W'(Bank));
    assign part1_request[i] = ready_i[i][1] && (target[1] == SLICE_W'(Bank));
    assign return_request[i] = return_i[i] && (target[0] == SLICE_W'(Bank));

    assign offered = offer_valid_q && offer_entry_q[i];
    assign part0 = part0_request[i] && !(offered && !offer_return_q && !offer_part_q);
    assign part1 = part1_request[i] && !(offered && !offer_return_q && offer_part_q);
    assign ret = return_request[i] && !(offered && offer_return_q);

    assign woken_request[i] = (part0 && woken_i[i][0]) || (part1 && woken_i[i][1]);
    assign other_request[i] = (part0 && !woken_i[i][0]) || (part1 && !woken_i[i][1]) || ret;
    assign woken_part1[i] = !(part0 && woken_i[i][0]);
    assign other_part1[i] = !(part0 && !woken_i[i][0]) && part1 && !woken_i[i][1];
    assign other_return[i] = !(part0 && !woken_i[i][0]) && !(part1 && !woken_i[i][1]);
  end

  // Serve loads woken by a fill ahead of the rest
  assign pick_wake = |woken_request;
  assign request   = pick_wake ? woken_request : other_request;

  csl_lq_pick #(
      .Entries(Entries)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .head_i   (head_i),
      .valid_o  (pick_valid),
      .grant_o  (pick_grant)
  );

  // Choose the part of the picked entry
  assign pick_part   = pick_wake ? |(pick_grant & woken_part1) : |(pick_grant & other_part1);
  assign pick_return = !pick_wake && |(pick_grant & other_return);

  // Read the picked entry
  always_comb begin
    pick_source = '0;
    for (int i = 0; i < Entries; i++) begin
      pick_source = pick_source | (source_i[i] & {$bits(lq_replay_source_t) {pick_grant[i]}});
    end
  end

  // Extend the assembled value of a split load
  always_comb begin
    unique case (pick_source.size)
      SIZE_B: begin
        extended = {
          {(XLEN - 8) {!pick_source.is_unsigned && pick_source.value[0][7]}}, pick_source.value[0]
        };
      end
      SIZE_H: begin
        extended = {
          {(XLEN - 16) {!pick_source.is_unsigned && pick_source.value[1][7]}},
          pick_source.value[1:0]
        };
      end
      SIZE_W: begin
        extended = {
          {(XLEN - 32) {!pick_source.is_unsigned && pick_source.value[3][7]}},
          pick_source.value[3:0]
        };
      end
      default: extended = pick_source.value;
    endcase
  end

  always_comb begin
    pick_uop = '0;
    pick_uop.kind = pick_return ? UOP_RETURN : UOP_LOAD;
    pick_uop.size = pick_source.size;
    pick_uop.is_unsigned = pick_source.is_unsigned;
    pick_uop.lq_id = pick_source.id;
    pick_uop.sq_id = pick_source.sq_id;
    pick_uop.va = pick_part ? {pick_source.addr[XLEN-1:3] + (XLEN - 3)'(1), 3'b000} :
        pick_source.addr;
    pick_uop.mask = pick_source.mask[pick_part];
    pick_uop.data = pick_return ? extended : '0;
    pick_uop.split = pick_source.split;
    pick_uop.part = pick_part;
    pick_uop.skip_stb1 = pick_source.skip_stb1;
  end

  // A held offer gives way to a pick that ranks above it: woken first, then
  // older, then the first part of the same load
  assign pick_better = pick_valid && ((pick_wake && !offer_wake_q) ||
      ((pick_wake == offer_wake_q) && (lq_older(
      pick_source.id, offer_id_q
  ) || ((pick_source.id == offer_id_q) && !pick_part))));

  // Offer only a part that still asks for this bank, and drop it in the cycle of its flush
  assign still_requested = offer_valid_q && |(offer_entry_q & (
      offer_return_q ? return_request : offer_part_q ? part1_request : part0_request));
  assign flushed = flush_valid_i && !lq_entry_older(offer_id_q, flush_lq_id_i);

  assign valid_o = still_requested && !flushed && !hide_i;

  // Load the pick once the offer is taken, lost or outranked
  assign load_pick = (valid_o && taken_i) || !still_requested || pick_better;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_entry_q <= '0;
      offer_part_q <= 1'b0;
      offer_return_q <= 1'b0;
      offer_wake_q <= 1'b0;
      offer_id_q <= '0;
    end else if (load_pick) begin
      offer_valid_q <= pick_valid;
      offer_entry_q <= pick_grant;
      offer_part_q <= pick_part;
      offer_return_q <= pick_return;
      offer_wake_q <= pick_wake;
      offer_id_q <= pick_source.id;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_pick) begin
      offer_uop_q <= pick_uop;
    end
  end

  assign uop_o = offer_uop_q;
  assign wake_o = offer_wake_q;
  assign grant_o = offer_entry_q;
  assign part_o = offer_part_q;
  assign return_o = offer_return_q;

  // Assertions

`ifndef SYNTHESIS
  a_return_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(offer_return_q && offer_part_q));

  a_one_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      offer_entry_q
  ) && (offer_valid_q == |offer_entry_q));

  a_wake_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_wake_q |-> offer_valid_q);

  logic [Entries-1:0] same_id;

  for (genvar i = 0; i < Entries; i++) begin : g_same_id
    assign same_id[i] = source_i[i].id == offer_id_q;
  end

  a_offer_names_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (offer_uop_q.lq_id == offer_id_q) && |(offer_entry_q & same_id));
`endif

endmodule
