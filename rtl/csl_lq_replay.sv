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
    input logic              [Cfg.lq_entries-1:0]                            from_head_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0]              ready_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0]              woken_i,
    input logic              [Cfg.lq_entries-1:0][LQ_PARTS-1:0][SLICE_W-1:0] bank_i,
    input logic              [Cfg.lq_entries-1:0]                            return_i,
    input lq_replay_source_t [Cfg.lq_entries-1:0]                            source_i,
    // The entries register their replay banks under this map, and only the
    // assertions sample it here
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_bank_map_e                                                     bank_map_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Pick stage
  logic [Entries-1:0] part0_request;
  logic [Entries-1:0] part1_request;
  logic [Entries-1:0] return_request;
  logic [Entries-1:0] woken_request;
  logic [Entries-1:0] other_request;
  logic [Entries-1:0] woken_part1;
  logic [Entries-1:0] other_part1;
  logic [Entries-1:0] other_return;
  logic [Entries-1:0] below_offer;
  logic [Entries-1:0] ahead;
  logic offer_from_head;
  logic woken_valid;
  logic other_valid;
  logic [Entries-1:0] woken_grant;
  logic [Entries-1:0] other_grant;
  logic pick_valid;
  logic [Entries-1:0] pick_grant;
  logic pick_wake;
  logic pick_part;
  logic pick_return;
  logic pick_better;
  logic load_pick;

  // Offer stage
  logic still_requested;
  lq_replay_source_t offer_source;
  logic [XLEN-1:0] extended;

  // Sort requests of this bank, leaving out the part on offer
  for (genvar i = 0; i < Entries; i++) begin : g_request
    logic offered;
    logic part0;
    logic part1;
    logic ret;

    assign part0_request[i] = ready_i[i][0] && (bank_i[i][0] == SLICE_W'(Bank));
    assign part1_request[i] = ready_i[i][1] && (bank_i[i][1] == SLICE_W'(Bank));
    assign return_request[i] = return_i[i] && (bank_i[i][0] == SLICE_W'(Bank));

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

  // Rank each entry against the offered one from the head and the one-hot
  // alone, so that no identifier is read behind the search
  for (genvar i = 0; i < Entries; i++) begin : g_age
    if (i == Entries - 1) begin : g_last
      assign below_offer[i] = 1'b0;
    end else begin : g_below
      assign below_offer[i] = |offer_entry_q[Entries-1:i+1];
    end

    // Part 0 ranks above part 1 of the same load
    assign ahead[i] = (offer_from_head ? (from_head_i[i] && below_offer[i]) :
        (from_head_i[i] || below_offer[i])) ||
        (offer_entry_q[i] && offer_part_q && !offer_return_q);
  end

  assign offer_from_head = |(offer_entry_q & from_head_i);

  // Search the woken parts and the rest side by side
  csl_lq_pick #(
      .Entries(Entries)
  ) u_woken_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .request_i  (woken_request),
      .from_head_i(from_head_i),
      .valid_o    (woken_valid),
      .grant_o    (woken_grant)
  );

  csl_lq_pick #(
      .Entries(Entries)
  ) u_other_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .request_i  (other_request),
      .from_head_i(from_head_i),
      .valid_o    (other_valid),
      .grant_o    (other_grant)
  );

  // Serve loads woken by a fill ahead of the rest
  assign pick_wake = woken_valid;
  assign pick_valid = woken_valid || other_valid;
  assign pick_grant = pick_wake ? woken_grant : other_grant;
  assign pick_part = pick_wake ? |(woken_grant & woken_part1) : |(other_grant & other_part1);
  assign pick_return = !pick_wake && |(other_grant & other_return);

  // The oldest request of a class outranks the offer when any request of that
  // class does, so the rank is found from the requests beside the search
  assign pick_better = offer_wake_q ? |(woken_request & ahead) :
      (pick_wake || |(other_request & ahead));

  // Offer only a part that still asks for this bank. A flush of this cycle
  // leaves the offer standing, because the bank turns a removed grant into an
  // idle slot and the entry's removal wins over the grant.
  assign still_requested = offer_valid_q && |(offer_entry_q & (
      offer_return_q ? return_request : offer_part_q ? part1_request : part0_request));

  assign valid_o = still_requested && !hide_i;

  // Load the pick once the offer is taken, lost or outranked
  assign load_pick = (valid_o && taken_i) || !still_requested || pick_better;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= 1'b0;
      offer_entry_q  <= '0;
      offer_part_q   <= 1'b0;
      offer_return_q <= 1'b0;
      offer_wake_q   <= 1'b0;
    end else if (load_pick) begin
      offer_valid_q  <= pick_valid;
      offer_entry_q  <= pick_grant;
      offer_part_q   <= pick_part;
      offer_return_q <= pick_return;
      offer_wake_q   <= pick_wake;
    end
  end

  // Read the offered entry
  always_comb begin
    offer_source = '0;
    for (int i = 0; i < Entries; i++) begin
      offer_source = offer_source | (source_i[i] & {$bits(lq_replay_source_t) {offer_entry_q[i]}});
    end
  end

  // Extend the assembled value of a split load
  always_comb begin
    unique case (offer_source.size)
      SIZE_B: begin
        extended = {
          {(XLEN - 8) {!offer_source.is_unsigned && offer_source.value[0][7]}},
          offer_source.value[0]
        };
      end
      SIZE_H: begin
        extended = {
          {(XLEN - 16) {!offer_source.is_unsigned && offer_source.value[1][7]}},
          offer_source.value[1:0]
        };
      end
      SIZE_W: begin
        extended = {
          {(XLEN - 32) {!offer_source.is_unsigned && offer_source.value[3][7]}},
          offer_source.value[3:0]
        };
      end
      default: extended = offer_source.value;
    endcase
  end

  always_comb begin
    uop_o = '0;
    uop_o.kind = offer_return_q ? UOP_RETURN : UOP_LOAD;
    uop_o.size = offer_source.size;
    uop_o.is_unsigned = offer_source.is_unsigned;
    uop_o.lq_id = offer_source.id;
    uop_o.sq_id = offer_source.sq_id;
    uop_o.va = offer_part_q ?
        {carry_flip(offer_source.addr[XLEN-1:3], offer_source.carry), 3'b000} : offer_source.addr;
    uop_o.mask = offer_source.mask[offer_part_q];
    uop_o.data = offer_return_q ? extended : '0;
    uop_o.split = offer_source.split;
    uop_o.part = offer_part_q;
    uop_o.skip_stb1 = offer_source.skip_stb1;
  end

  assign wake_o   = offer_wake_q;
  assign grant_o  = offer_entry_q;
  assign part_o   = offer_part_q;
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

  // Offer each part to the bank of its address under the map in force
  a_offer_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> replay_bank(
      Cfg, bank_map_i, uop_o.va, uop_o.lq_id[0]
  ) == SLICE_W'(Bank));

  // Compare the pick with the offer by their identifiers, as a second opinion
  // on the rank taken from the head and the one-hot
  lq_id_t pick_id;
  logic   id_better;

  always_comb begin
    pick_id = '0;
    for (int i = 0; i < Entries; i++) begin
      pick_id = pick_id | (source_i[i].id & {LQ_ID_W{pick_grant[i]}});
    end
  end

  assign id_better = pick_valid && ((pick_wake && !offer_wake_q) ||
      ((pick_wake == offer_wake_q) && (lq_older(
      pick_id, offer_source.id
  ) || ((pick_id == offer_source.id) && !pick_part))));

  a_rank_matches_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      still_requested |-> pick_better == id_better);
`endif

endmodule
