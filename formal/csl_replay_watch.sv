// Replay bound checks for the top-level simulations

module csl_replay_watch
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned Bank = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Ready parts, their banks and their loads
    input logic              [Entries-1:0][LQ_PARTS-1:0]              ready_i,
    input logic              [Entries-1:0][LQ_PARTS-1:0][SLICE_W-1:0] bank_i,
    input logic                                                       pairs_i,
    input logic              [Entries-1:0][LQ_PARTS-1:0]              woken_i,
    input lq_replay_source_t [Entries-1:0]                            source_i,

    // Offer to the bank and the offer register behind it
    input logic     valid_i,
    input csl_uop_t uop_i,
    input logic     wake_i,
    input logic     taken_i,
    input logic     offer_valid_i,
    input logic     offer_wake_i,
    input lq_id_t   offer_id_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned SumW = CountW + 1;
  localparam int unsigned Slack = 2;

  // Send even entries to the lower bank of a replicated pair and odd ones to the upper bank
  logic [Entries-1:0][LQ_PARTS-1:0] ready;

  for (genvar i = 0; i < Entries; i++) begin : g_ready
    for (genvar p = 0; p < LQ_PARTS; p++) begin : g_part
      assign ready[i][p] = ready_i[i][p] &&
          ((bank_i[i][p] | (pairs_i ? SLICE_W'(i % 2) : '0)) == SLICE_W'(Bank));
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    for (genvar p = 0; p < LQ_PARTS; p++) begin : g_part
      logic granted;
      logic offered_other;
      logic withheld;
      logic excused;
      logic start;
      logic watch_q;
      logic [CountW-1:0] since_q;
      logic [CountW-1:0] excused_q;
      logic [CountW-1:0] since_now;
      logic [CountW-1:0] excused_now;

      assign granted = valid_i && taken_i && (uop_i.kind == UOP_LOAD) &&
          (uop_i.lq_id == source_i[i].id) && (uop_i.part == 1'(p));

      // Count a slot taken by a higher rank, an older load or the same load, and an offer
      // ahead of the part that was withdrawn
      assign offered_other = valid_i && !granted && ((uop_i.lq_id == source_i[i].id) || lq_older(
          uop_i.lq_id, source_i[i].id
      ) || (wake_i && !woken_i[i][p]));
      assign withheld = offer_valid_i && !valid_i && ((offer_wake_i && !woken_i[i][p]) ||
          (offer_id_i == source_i[i].id) || lq_older(
          offer_id_i, source_i[i].id
      ));
      assign excused = !taken_i || offered_other || withheld;

      assign start = !watch_q && ready[i][p];
      assign since_now = start ? '0 : since_q;
      assign excused_now = (start ? '0 : excused_q) + CountW'(excused && (excused_q != '1));

      // Follow the part from the cycle it is ready for this bank until its grant
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          watch_q   <= 1'b0;
          since_q   <= '0;
          excused_q <= '0;
        end else begin
          watch_q   <= ready[i][p] && !granted;
          since_q   <= (since_now == '1) ? since_now : since_now + CountW'(1);
          excused_q <= excused_now;
        end
      end

      // Grant a ready part within the slack and the slots taken ahead of it
      a_replay_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ready[i][p] && !granted |->
          SumW'(since_now) + SumW'(1) <= SumW'(Slack) + SumW'(excused_now))
      else
        $error(
            "LQ entry %0d part %0d waited %0d cycles for a replay with %0d excused",
            i,
            p,
            since_now,
            excused_now
        );
    end
  end

endmodule

bind csl_lq_replay csl_replay_watch #(
    .Entries(Cfg.lq_entries),
    .Bank   (Bank)
) u_replay_watch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ready_i      (ready_i),
    .bank_i       (bank_i),
    .pairs_i      (pairs_replicated(Cfg, bank_map_i)),
    .woken_i      (woken_i),
    .source_i     (source_i),
    .valid_i      (valid_o),
    .uop_i        (uop_o),
    .wake_i       (wake_o),
    .taken_i      (taken_i),
    .offer_valid_i(offer_valid_q),
    .offer_wake_i (offer_wake_q),
    .offer_id_i   (offer_source.id)
);
