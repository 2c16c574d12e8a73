// STB2 write-out

module csl_stb2_out
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned Banks = SLICES,
    localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES),
    localparam int unsigned CreditW = $clog2(Cfg.wb_entries + 1),
    localparam int unsigned WindowSlots = 2 * COMMIT_STORES,
    localparam int unsigned CountW = SQ_ID_W + 1,
    localparam int unsigned Reach = 2 * COMMIT_STORES,
    localparam int unsigned MapLsb = LINE_OFFSET_W,
    localparam int unsigned MapMsb = 13
) (
    input logic clk_i,
    input logic rst_ni,

    // Head of STB2 and the entries it reads
    input sq_id_t                                 head_i,
    input logic                                   head_part_i,
    input sq_id_t                                 commit_next_i,
    input logic          [        Depth-1:0]      valid_i,
    input logic          [        Depth-1:0]      committed_i,
    input logic          [        Depth-1:0]      wrap_i,
    input logic          [        Depth-1:0]      split_i,
    input logic          [        Depth-1:0]      sc_i,
    input logic          [        Depth-1:0]      sc_success_i,
    input pa_t                                    pa_i         [Depth][Parts],
    input va_t                                    va_i         [Depth][Parts],
    input logic          [GRANULE_BYTES-1:0]      mask_i       [Depth][Parts],
    input logic          [GRANULE_BYTES-1:0][7:0] data_i       [Depth][Parts],
    input csl_bank_map_e                          bank_map_i,

    // Parts leaving STB2 in this cycle
    output logic [COMMIT_STORES-1:0]               go_o,
    output logic [COMMIT_STORES-1:0][SQ_IDX_W-1:0] index_o,
    output logic [COMMIT_STORES-1:0]               part_o,
    output logic [COMMIT_STORES-1:0]               last_o,

    // Drain, taken as the parts leave STB2
    output logic              [COMMIT_STORES-1:0] drain_valid_o,
    output csl_store_commit_t [COMMIT_STORES-1:0] drain_o,
    input  logic                                  drain_ready_i,

    // Write buffers, written from the stage in the next cycle
    input  logic              [Banks-1:0][CreditW-1:0] wb_credit_i,
    output logic              [Banks-1:0]              wb_valid_o,
    output csl_store_commit_t [Banks-1:0]              wb_o,
    input  logic              [Banks-1:0]              wb_ready_i,

    // Stores that loads in C1 cannot see in the cache yet, oldest first
    output logic   [WindowSlots-1:0]                    window_valid_o,
    output logic   [WindowSlots-1:0][PA_W-1:GranuleLsb] window_granule_o,
    output logic   [WindowSlots-1:0][GRANULE_BYTES-1:0] window_mask_o,
    output sq_id_t [WindowSlots-1:0]                    window_sq_id_o,

    output sq_id_t visible_sq_id_o,
    output logic   stage_empty_o
);

  // Write both banks of a replicated pair, otherwise the bank of the line
  function automatic logic [Banks-1:0] target_banks(va_t va, csl_bank_map_e map);
    logic [Banks-1:0] targets;
    targets = Banks'(1) << home_bank(Cfg, map, va);
    if (pairs_replicated(Cfg, map)) begin
      targets = targets | (targets << 1);
    end
    return targets;
  endfunction

  function automatic logic [CountW-1:0] sq_distance(sq_id_t from, sq_id_t to);
    logic [CountW-1:0] span;
    span = CountW'(to[SQ_IDX_W-1:0]) - CountW'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) span = span + CountW'(Depth);
    return span;
  endfunction

  // Address bits that choose the target banks and the alias
  function automatic va_t map_va(logic [MapMsb:MapLsb] bits);
    va_t va;
    va = '0;
    va[MapMsb:MapLsb] = bits;
    return va;
  endfunction

  int unsigned map_count;

  assign map_count = map_banks(Cfg, bank_map_i);

  typedef struct packed {
    pa_t                           pa;
    logic [MapMsb:MapLsb]          va_bits;
    logic [GRANULE_BYTES-1:0]      mask;
    logic [GRANULE_BYTES-1:0][7:0] data;
  } part_t;

  // A part offered for write-out. It is ready when its store had committed by
  // the cycle in which it was read, and its payload and split bit are final
  // from then on.
  typedef struct packed {
    sq_id_t sq_id;
    logic   part;
    logic   last;
  } offer_t;

  function automatic part_t read_part(logic [SQ_IDX_W-1:0] entry, logic part);
    part_t record;
    record.pa      = pa_i[entry][part];
    record.va_bits = va_i[entry][part][MapMsb:MapLsb];
    record.mask    = mask_i[entry][part];
    record.data    = data_i[entry][part];
    return record;
  endfunction

  logic [COMMIT_STORES-1:0] out_ready;
  logic [COMMIT_STORES-1:0][Banks-1:0] out_targets;
  logic [COMMIT_STORES-1:0][Banks-1:0] out_others;
  logic [COMMIT_STORES-1:0] out_sc;
  logic [COMMIT_STORES-1:0] out_offer;
  logic out_drain_ready;
  csl_store_commit_t [COMMIT_STORES-1:0] out_record;
  logic [COMMIT_STORES-1:0] offer_ready_q;
  offer_t [COMMIT_STORES-1:0] offer_q;
  part_t [COMMIT_STORES-1:0] payload_q;
  logic [Reach-1:0] upcoming_ready;
  offer_t [Reach-1:0] upcoming;
  part_t [Reach-1:0] upcoming_payload;

  // Read the four parts from the head on, one cycle before they can be
  // offered. The offer then leaves from registers, which keeps the entry read
  // off the drain and the write-out stage.
  always_comb begin
    sq_id_t [Reach-1:0] id;
    logic [Reach-1:0] split;
    logic [CountW-1:0] committed_ahead;
    int unsigned count;
    sq_id_t next;
    next = head_i;
    for (int unsigned step = 0; step < Reach; step++) begin
      id[step] = next;
      next = sq_inc(next, Depth);
    end
    committed_ahead = sq_distance(head_i, commit_next_i);
    upcoming_ready = '0;
    upcoming = '0;
    upcoming_payload = '0;
    count = 0;
    for (int unsigned step = 0; step < Reach; step++) begin
      split[step] = split_i[id[step][SQ_IDX_W-1:0]];
      for (int unsigned part = 0; part < Parts; part++) begin
        logic present;
        present = (part == 0) ? !((step == 0) && head_part_i) : split[step];
        if (present && (count < Reach) && !((step == Reach - 1) && (part != 0))) begin
          upcoming_ready[count] = CountW'(step) < committed_ahead;
          upcoming[count].sq_id = id[step];
          upcoming[count].part = 1'(part);
          upcoming[count].last = (part != 0) || !split[step];
          upcoming_payload[count] = read_part(id[step][SQ_IDX_W-1:0], 1'(part));
        end
        if (present) count++;
      end
    end
  end

  // Offer the head part and the part after it
  always_comb begin
    for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
      logic [SQ_IDX_W-1:0] entry;
      va_t va;
      entry = offer_q[slot].sq_id[SQ_IDX_W-1:0];
      va = map_va(payload_q[slot].va_bits);
      index_o[slot] = entry;
      part_o[slot] = offer_q[slot].part;
      last_o[slot] = offer_q[slot].last;
      out_ready[slot] = offer_ready_q[slot];
      out_sc[slot] = sc_i[entry];
      out_targets[slot] = (sc_i[entry] && !sc_success_i[entry]) ? '0 : target_banks(va, bank_map_i);
      out_record[slot].sq_id = offer_q[slot].sq_id;
      out_record[slot].pa = payload_q[slot].pa;
      out_record[slot].alias_bits = alias_of(va, map_count);
      out_record[slot].mask = payload_q[slot].mask;
      out_record[slot].data = payload_q[slot].data;
      out_record[slot].barrier = 1'b0;
    end
  end

  // Move the offer on by the parts that leave in this cycle
  logic [1:0] parts_out;

  assign parts_out = 2'(go_o[0]) + 2'(go_o[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_ready_q <= '0;
      for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
        offer_q[slot] <= '{sq_id: sq_id_t'(slot), part: 1'b0, last: 1'b1};
      end
    end else begin
      for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
        offer_ready_q[slot] <= upcoming_ready[32'(parts_out)+slot];
        offer_q[slot] <= upcoming[32'(parts_out)+slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
      payload_q[slot] <= upcoming_payload[32'(parts_out)+slot];
    end
  end

  // Stage between STB2 and the write buffers
  logic [COMMIT_STORES-1:0] stage_valid_q;
  logic [COMMIT_STORES-1:0][Banks-1:0] stage_targets_q;
  csl_store_commit_t [COMMIT_STORES-1:0] stage_q;
  logic [Banks-1:0] stage_banks;
  logic [Banks-1:0] credit_ok;

  // A bank has room for one more store when its registered free count exceeds
  // the store that the stage writes into it in this cycle. The count never
  // looks at line matches, because a store that leaves STB2 must never be
  // refused by its write buffer.
  assign stage_banks = stage_targets_q[0] | stage_targets_q[1];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_credit
    assign credit_ok[bank] = wb_credit_i[bank] > CreditW'(stage_banks[bank]);
  end

  // Leave when the drain and every target bank have room. A second part
  // leaves only beside the first and never into the same bank. An SC leaves
  // alone and needs no drain.
  always_comb begin
    for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
      out_others[slot] = ~out_targets[slot] | credit_ok;
    end
    out_offer[0] = out_ready[0] && (&out_others[0]);
    out_offer[1] = out_offer[0] && !out_sc[0] && !out_sc[1] && out_ready[1] &&
        (&out_others[1]) && ((out_targets[0] & out_targets[1]) == '0);
    out_drain_ready = drain_ready_i || out_sc[0];
    drain_valid_o = out_offer & ~out_sc;
    go_o = out_offer & {COMMIT_STORES{out_drain_ready}};
  end

  assign drain_o = out_record;

  // Load the stage with the parts that leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      stage_targets_q <= '0;
    end else begin
      stage_valid_q <= go_o;
      for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
        stage_targets_q[slot] <= go_o[slot] ? out_targets[slot] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= out_record;
  end

  // Write each staged part into its banks
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      wb_valid_o[bank] = stage_targets_q[0][bank] || stage_targets_q[1][bank];
      wb_o[bank] = stage_targets_q[0][bank] ? stage_q[0] : stage_q[1];
    end
  end

  // Keep the staged parts for one more cycle of checks
  logic [COMMIT_STORES-1:0] window_valid_q;
  logic [COMMIT_STORES-1:0][PA_W-1:GranuleLsb] window_granule_q;
  logic [COMMIT_STORES-1:0][GRANULE_BYTES-1:0] window_mask_q;
  sq_id_t [COMMIT_STORES-1:0] window_sq_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
    end else begin
      window_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
      window_granule_q[slot] <= stage_q[slot].pa[PA_W-1:GranuleLsb];
      window_mask_q[slot] <= stage_q[slot].mask;
      window_sq_id_q[slot] <= stage_q[slot].sq_id;
    end
  end

  // Order the window oldest first, the written parts ahead of the staged ones
  always_comb begin
    for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
      window_valid_o[slot] = window_valid_q[slot];
      window_granule_o[slot] = window_granule_q[slot];
      window_mask_o[slot] = window_mask_q[slot];
      window_sq_id_o[slot] = window_sq_id_q[slot];
      window_valid_o[COMMIT_STORES+slot] = stage_valid_q[slot];
      window_granule_o[COMMIT_STORES+slot] = stage_q[slot].pa[PA_W-1:GranuleLsb];
      window_mask_o[COMMIT_STORES+slot] = stage_q[slot].mask;
      window_sq_id_o[COMMIT_STORES+slot] = stage_q[slot].sq_id;
    end
  end

  // A staged store is not in its write buffer yet
  assign visible_sq_id_o = stage_valid_q[0] ? stage_q[0].sq_id : head_i;
  assign stage_empty_o   = !stage_valid_q[0];

  // Assertions

`ifndef SYNTHESIS
  // The credit guarantees that every staged part is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_valid_o & ~wb_ready_i) == '0);

  // The second slot is used only beside the first, in another bank
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q[1] |-> stage_valid_q[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_targets_q[0] & stage_targets_q[1]) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_o[1] |-> go_o[0]);

  // The offer starts at the head, and a ready part is a committed one whose
  // payload equals the entry in this cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (offer_q[0].sq_id == head_i) && (offer_q[0].part == head_part_i));
  for (genvar slot = 0; slot < COMMIT_STORES; slot++) begin : g_offer_assert
    logic [SQ_IDX_W-1:0] entry;
    logic part;
    assign entry = offer_q[slot].sq_id[SQ_IDX_W-1:0];
    assign part  = offer_q[slot].part;
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_ready_q[slot] == (valid_i[entry] && committed_i[entry] &&
                                (wrap_i[entry] == offer_q[slot].sq_id[SQ_ID_W-1])));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_ready_q[slot] |-> (offer_q[slot].last == (part || !split_i[entry])) &&
        (payload_q[slot] == read_part(
        entry, part
    )) && (out_targets[slot] == ((sc_i[entry] && !sc_success_i[entry]) ? '0 : target_banks(
        va_i[entry][part], bank_map_i
    ))) && (out_record[slot].alias_bits == alias_of(
        va_i[entry][part], map_count
    )));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_ready_q[1] |-> offer_ready_q[0]);

  // Parts leave in program order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go_o[0] |-> out_record[0].sq_id == head_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q[0] && go_o[0] |-> !sq_older(
      out_record[0].sq_id, stage_q[0].sq_id
  ));

  initial begin
    assert (COMMIT_STORES == 2);
  end
`endif

endmodule
