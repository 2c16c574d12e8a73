// Bank slot arbiter

module csl_dbank_arb #(
    // Cycles a replay offers without a grant before it ranks above reroutes
    parameter int unsigned Patience  = 2,
    // Cycles from a fill write to the arrival of its first woken load
    parameter int unsigned WakeDelay = 4
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Requests of this cycle
    input logic write_slot_i,
    input logic e1_valid_i,
    input logic fill_valid_i,
    input logic wake_valid_i,
    input logic probe_valid_i,
    input logic wb_valid_i,
    input logic wb_two_slot_i,
    input logic wb_forced_i,
    input logic reroute_valid_i,
    input logic lq_valid_i,
    input logic sq_valid_i,

    // Probe hold of a filled line, and a woken load that a bank fence hides from the slot
    input  logic fill_write_i,
    input  logic probe_fill_line_i,
    output logic probe_held_o,
    input  logic wake_hidden_i,
    input  logic fence_clear_i,

    // Partner bank of a replicated pair, which takes fills, probes and pair replays in the same slot
    input  logic partner_fill_ok_i,
    input  logic partner_probe_ok_i,
    input  logic partner_sq_ok_i,
    input  logic pair_hold_i,
    input  logic sq_pair_i,
    output logic fill_ok_o,
    output logic probe_ok_o,
    output logic sq_ok_o,

    // Issue readiness and grants
    output logic running_o,
    output logic slot_allow_o,
    output logic grant_e1_o,
    output logic grant_fill_o,
    output logic grant_wake_o,
    output logic grant_probe_o,
    output logic grant_wb_o,
    output logic grant_reroute_o,
    output logic grant_lq_o,
    output logic grant_sq_o
);

  localparam int unsigned HoldW = $clog2(WakeDelay + 1);

  logic running_q;
  logic withhold_q;
  logic withhold_d;
  logic allow_q;
  logic wb_want_q;
  logic wb_want_d;
  logic yield_q;
  logic yield_d;
  logic [1:0] lq_age_q;
  logic [1:0] sq_age_q;
  logic sq_turn_q;
  logic [HoldW-1:0] hold_q;

  logic promised;
  logic two_slot_ok;
  logic fill_go;
  logic wb_ok;
  logic wb_high;
  logic wb_mid;
  logic idle;
  logic waiting;
  logic lq_idle;
  logic lq_aged;
  logic sq_aged;
  logic sq_go;
  logic sq_rank;
  logic pair_wait;
  logic wb_low;
  logic probe_go;

  // Issue readiness comes from registered state only
  assign running_o = running_q;
  assign slot_allow_o = !withhold_q;

  // Hold a probe of the line just filled from the fill write through the cycle in which the first
  // woken load arrives. The woken loads outrank the probe from then on, because the LQ offers them
  // back to back, so they read the line before the probe invalidates it.
  assign probe_held_o = probe_fill_line_i && (fill_write_i || (hold_q != '0));
  assign probe_go = probe_valid_i && !probe_held_o;

  // A slot promised last cycle belongs to the issued µop
  assign promised = allow_q && e1_valid_i;

  // A two-slot read needs the following slot unpromised
  assign two_slot_ok = withhold_q;
  assign wb_ok = wb_valid_i && (!wb_two_slot_i || (two_slot_ok && !pair_hold_i));

  // Offer the slot to a pair fill or probe, granted only when the partner offers it too
  assign fill_ok_o = running_q && !write_slot_i && !promised && two_slot_ok;
  assign fill_go = fill_valid_i && fill_ok_o && partner_fill_ok_i;
  assign probe_ok_o = running_q && !write_slot_i && !promised && !fill_go && !wake_valid_i;

  // Replays that waited long enough go ahead of reroutes. Aged LQ and STB2
  // replays take turns, so that neither can keep the other waiting.
  // A load woken by a fill stands in for the LQ offer, which waits behind it.
  // The LQ port stays aged through its grants while it keeps offering, so the
  // replays queued behind an aged one go out one a slot.
  assign lq_idle = !lq_valid_i && !wake_valid_i;
  assign lq_aged = lq_valid_i && (32'(lq_age_q) >= Patience);
  assign sq_aged = sq_valid_i && (32'(sq_age_q) >= Patience);

  // Forced updates yield once to a waiting reroute
  assign wb_high = wb_ok && wb_forced_i && !(yield_q && reroute_valid_i);
  assign wb_mid = wb_ok && wb_forced_i;

  // Offer the slot to a pair replay, granted only when the partner offers it too. The offer
  // leaves out fills and probes that wait for the partner, so it needs no partner input. While a
  // pair replay waits, no idle two-slot update starts, or the write halves of the two banks could
  // take turns at blocking it.
  assign sq_rank = sq_aged ? !(lq_aged && !sq_turn_q) :
      (sq_valid_i && !reroute_valid_i && !wb_mid && !lq_valid_i);
  assign sq_ok_o = running_q && !write_slot_i && !promised && !pair_hold_i && !wake_valid_i &&
      !wb_high && sq_rank;
  assign sq_go = !sq_pair_i || (sq_ok_o && partner_sq_ok_i);
  assign pair_wait = sq_valid_i && sq_pair_i;
  assign wb_low = wb_ok && !(pair_wait && wb_two_slot_i);

  // Pick the winner, highest priority first
  always_comb begin
    grant_e1_o = 1'b0;
    grant_fill_o = 1'b0;
    grant_wake_o = 1'b0;
    grant_probe_o = 1'b0;
    grant_wb_o = 1'b0;
    grant_reroute_o = 1'b0;
    grant_lq_o = 1'b0;
    grant_sq_o = 1'b0;
    if (!running_q || write_slot_i) begin
      // Reset, or the write half of a reserved pair
    end else if (promised) begin
      grant_e1_o = 1'b1;
    end else if (fill_go) begin
      grant_fill_o = 1'b1;
    end else if (wake_valid_i) begin
      grant_wake_o = 1'b1;
    end else if (probe_go && partner_probe_ok_i) begin
      grant_probe_o = 1'b1;
    end else if (wb_high) begin
      grant_wb_o = 1'b1;
    end else if (lq_aged && !(sq_aged && sq_go && sq_turn_q)) begin
      grant_lq_o = 1'b1;
    end else if (sq_aged && sq_go) begin
      grant_sq_o = 1'b1;
    end else if (reroute_valid_i) begin
      grant_reroute_o = 1'b1;
    end else if (wb_mid) begin
      grant_wb_o = 1'b1;
    end else if (lq_valid_i) begin
      grant_lq_o = 1'b1;
    end else if (sq_valid_i && sq_go) begin
      grant_sq_o = 1'b1;
    end else if (e1_valid_i) begin
      grant_e1_o = 1'b1;
    end else if (wb_low) begin
      grant_wb_o = 1'b1;
    end
  end

  // Withhold issue while another source waits for a slot
  assign idle = !e1_valid_i && !fill_valid_i && !wake_valid_i && !probe_go &&
      !reroute_valid_i && !lq_valid_i && !sq_valid_i;
  assign wb_want_d = wb_valid_i && !grant_wb_o && (wb_want_q || idle);

  // A woken load hides any replay queued behind it on the LQ port, so issue is withheld while one
  // is offered, granted or not. Otherwise slots promised during a wake burst would push that
  // replay past its bound. The grant of an aged LQ replay withholds issue for the same reason.
  assign waiting = (fill_valid_i && !grant_fill_o) || wake_valid_i ||
      (probe_go && !grant_probe_o) || (reroute_valid_i && !grant_reroute_o) ||
      (lq_valid_i && (!grant_lq_o || lq_aged)) || (sq_valid_i && !grant_sq_o) ||
      (wb_valid_i && !grant_wb_o && wb_forced_i) || wb_want_d;
  assign withhold_d = !running_q || waiting;

  // Track the one forced update granted while a reroute waits
  always_comb begin
    yield_d = yield_q;
    if (grant_reroute_o || !reroute_valid_i) begin
      yield_d = 1'b0;
    end else if (grant_wb_o && wb_forced_i) begin
      yield_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      withhold_q <= 1'b1;
      allow_q <= 1'b0;
      wb_want_q <= 1'b0;
      yield_q <= 1'b0;
      lq_age_q <= '0;
      sq_age_q <= '0;
      sq_turn_q <= 1'b0;
      hold_q <= '0;
    end else begin
      running_q <= 1'b1;
      withhold_q <= withhold_d;
      allow_q <= slot_allow_o;
      wb_want_q <= wb_want_d;
      yield_q <= yield_d;
      lq_age_q <= lq_idle ? '0 : (lq_age_q == '1) ? lq_age_q : lq_age_q + 2'd1;
      sq_age_q <= (!sq_valid_i || grant_sq_o) ? '0 : (sq_age_q == '1) ? sq_age_q : sq_age_q + 2'd1;
      if (fill_write_i) begin
        hold_q <= HoldW'(WakeDelay);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - HoldW'(1);
      end
      if (grant_lq_o && lq_aged) begin
        sq_turn_q <= 1'b1;
      end else if (grant_sq_o) begin
        sq_turn_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [7:0] grants;
  assign grants = {
    grant_e1_o,
    grant_fill_o,
    grant_wake_o,
    grant_probe_o,
    grant_wb_o,
    grant_reroute_o,
    grant_lq_o,
    grant_sq_o
  };

  // One grant per slot, none in a reserved write slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grants))
  else $error("more than one grant in a slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_slot_i |-> grants == '0)
  else $error("grant in a reserved write slot");

  // A promised slot goes to the issued µop
  assert property (@(posedge clk_i) disable iff (!rst_ni) allow_q && e1_valid_i |-> grant_e1_o)
  else $error("slot_allow promise broken");

  // Issued µops arrive only in promised slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_i |-> allow_q)
  else $error("issued µop without slot_allow");

  // Reroute bound: a waiting reroute loses at most RerouteLostMax slots to
  // sources below fills, woken loads, probes and forced updates. The two
  // slots promised to issue before it arrived and the write half of a pair
  // already started account for the allowance of three.
  localparam int unsigned RerouteLostMax = 3;
  logic higher_taken;
  logic higher_pair_q;
  logic [3:0] reroute_lost_q;
  assign higher_taken = grant_fill_o || grant_wake_o || grant_probe_o ||
      (grant_wb_o && wb_forced_i) || (write_slot_i && higher_pair_q) ||
      (grant_lq_o && lq_aged) || (grant_sq_o && sq_aged);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      higher_pair_q <= 1'b0;
    end else begin
      higher_pair_q <= grant_fill_o || (grant_wb_o && wb_forced_i);
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reroute_lost_q <= '0;
    end else if (!reroute_valid_i || grant_reroute_o) begin
      reroute_lost_q <= '0;
    end else if (!higher_taken && (reroute_lost_q != '1)) begin
      reroute_lost_q <= reroute_lost_q + 4'd1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) reroute_lost_q <= 4'(RerouteLostMax))
  else $error("reroute waited past its bound");

  // Replay bound: an offered LQ or STB2 replay loses at most ReplayLostMax
  // slots to sources other than fills, woken loads, probes and forced
  // updates: Patience before it ages, which also covers issues promised
  // before it arrived, one to the aged replay of the other source and one to
  // the write half of an idle write-buffer update. A slot that a pair replay loses because the
  // partner cannot take it is left to the pair check of the top level.
  localparam int unsigned ReplayLostMax = Patience + 2;
  logic replay_higher;
  logic [3:0] lq_lost_q;
  logic [3:0] sq_lost_q;
  assign replay_higher = grant_fill_o || grant_wake_o || grant_probe_o ||
      (grant_wb_o && wb_forced_i) || (write_slot_i && higher_pair_q);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_lost_q <= '0;
      sq_lost_q <= '0;
    end else begin
      if (lq_idle || grant_lq_o) begin
        lq_lost_q <= '0;
      end else if (lq_valid_i && !replay_higher && (lq_lost_q != '1)) begin
        lq_lost_q <= lq_lost_q + 4'd1;
      end
      if (!sq_valid_i || grant_sq_o) begin
        sq_lost_q <= '0;
      end else if (!replay_higher && !(sq_pair_i && !partner_sq_ok_i) && (sq_lost_q != '1)) begin
        sq_lost_q <= sq_lost_q + 4'd1;
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_lost_q <= 4'(ReplayLostMax))
  else $error("LQ replay waited past its bound");
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lost_q <= 4'(ReplayLostMax))
  else $error("STB2 replay waited past its bound");

  // A probe of a filled line never goes ahead of the first woken load of the fill. The hold must
  // end no earlier than the cycle in which that load arrives, and a load arriving up to WakeDelay
  // cycles after the hold still counts as late. A bank fence hides woken loads from the slot
  // while it lets probes go, and clears the line before they return. Later woken loads can belong
  // to other fills, because a fence moves loads to the banks of the new map.
  // The clear cycle ends the check. It invalidates the line, so a probe granted after it finds no
  // copy, and a woken load that arrives after it replays under the new map and misses. In variant
  // B the loads of a fill can wait on the other bank of the pair and reach this bank only then.
  localparam int unsigned WindowW = $clog2(2 * WakeDelay + 1);
  logic wake_seen_q;
  logic probe_early_q;
  logic [WindowW-1:0] window_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_seen_q   <= 1'b0;
      probe_early_q <= 1'b0;
      window_q      <= '0;
    end else if (fill_write_i) begin
      wake_seen_q   <= 1'b0;
      probe_early_q <= 1'b0;
      window_q      <= WindowW'(2 * WakeDelay);
    end else if (fence_clear_i) begin
      probe_early_q <= 1'b0;
      window_q      <= '0;
    end else begin
      wake_seen_q <= wake_seen_q || wake_valid_i || wake_hidden_i;
      if (grant_probe_o && probe_fill_line_i && !wake_seen_q) begin
        probe_early_q <= 1'b1;
      end
      if (window_q != '0) begin
        window_q <= window_q - WindowW'(1);
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_early_q && !wake_seen_q && (window_q != '0) |-> !wake_valid_i)
  else $error("probe of a filled line granted ahead of its first woken load");
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_probe_o |-> !probe_held_o && !wake_valid_i)
  else $error("probe granted while held or while a woken load waits");

  // A two-slot read is granted only when its write slot is unpromised
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fill_o || (grant_wb_o && wb_two_slot_i) |-> !slot_allow_o)
  else $error("two-slot read granted under a promise");
`endif

endmodule
