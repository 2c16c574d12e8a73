// Bank slot arbiter proof harness

module csl_bank_slot_formal #(
    localparam int unsigned LostMax = 4,
    localparam int unsigned CountW  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input logic e1_valid_i,
    input logic fill_valid_i,
    input logic probe_valid_i,
    input logic probe_fill_line_i,
    input logic wb_valid_i,
    input logic wb_two_slot_i,
    input logic wb_forced_i,
    input logic reroute_valid_i,
    input logic lq_offer_i,
    input logic lq_wake_i,
    input logic sq_valid_i,
    input logic fence_clear_i,

    // Partner bank of a pair
    input logic pair_active_i,
    input logic partner_fill_ok_i,
    input logic partner_probe_ok_i,
    input logic sq_pair_i,
    input logic partner_sq_ok_i
);

  logic write_slot;
  logic fill_write;
  logic fill_request;
  logic probe_request;
  logic probe_held;
  logic lq_valid;
  logic wake_valid;
  logic slot_allow;
  logic grant_e1;
  logic grant_fill;
  logic grant_wake;
  logic grant_probe;
  logic grant_wb;
  logic grant_reroute;
  logic grant_lq;
  logic grant_sq;
  logic fill_ok;
  logic probe_ok;
  logic sq_ok;
  logic sq_pair;
  logic running;

  logic fill_read_q;
  logic fill_write_q;
  logic wb_read_q;
  logic higher_write_q;
  logic allow_q;

  // Drive the arbiter as the bank does
  assign lq_valid = lq_offer_i && !lq_wake_i;
  assign wake_valid = lq_offer_i && lq_wake_i;
  assign write_slot = fill_read_q || wb_read_q;
  assign fill_write = fill_write_q;
  assign fill_request = fill_valid_i && !fill_read_q && !fill_write_q;
  assign probe_request = probe_valid_i && !probe_held;
  assign sq_pair = pair_active_i && sq_pair_i;

  csl_dbank_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_slot_i      (write_slot),
      .e1_valid_i        (e1_valid_i),
      .fill_valid_i      (fill_request),
      .wake_valid_i      (wake_valid),
      .probe_valid_i     (probe_valid_i),
      .wb_valid_i        (wb_valid_i),
      .wb_two_slot_i     (wb_two_slot_i),
      .wb_forced_i       (wb_forced_i),
      .reroute_valid_i   (reroute_valid_i),
      .lq_valid_i        (lq_valid),
      .sq_valid_i        (sq_valid_i),
      .fill_write_i      (fill_write),
      .probe_fill_line_i (probe_fill_line_i),
      .probe_held_o      (probe_held),
      .wake_hidden_i     (lq_wake_i && !lq_offer_i),
      .fence_clear_i     (fence_clear_i),
      .running_o         (running),
      .slot_allow_o      (slot_allow),
      .grant_e1_o        (grant_e1),
      .grant_fill_o      (grant_fill),
      .grant_wake_o      (grant_wake),
      .grant_probe_o     (grant_probe),
      .grant_wb_o        (grant_wb),
      .grant_reroute_o   (grant_reroute),
      .grant_lq_o        (grant_lq),
      .grant_sq_o        (grant_sq),
      .partner_fill_ok_i (!pair_active_i || partner_fill_ok_i),
      .partner_probe_ok_i(!pair_active_i || partner_probe_ok_i),
      .pair_hold_i       (pair_active_i && (fill_request || probe_request)),
      .partner_sq_ok_i   (partner_sq_ok_i),
      .sq_pair_i         (sq_pair),
      .fill_ok_o         (fill_ok),
      .probe_ok_o        (probe_ok),
      .sq_ok_o           (sq_ok)
  );

  // Follow the reserved pairs and the issue promise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_read_q <= 1'b0;
      fill_write_q <= 1'b0;
      wb_read_q <= 1'b0;
      higher_write_q <= 1'b0;
      allow_q <= 1'b0;
    end else begin
      fill_read_q <= grant_fill;
      fill_write_q <= fill_read_q;
      wb_read_q <= grant_wb && wb_two_slot_i;
      higher_write_q <= grant_fill || (grant_wb && wb_two_slot_i && wb_forced_i);
      allow_q <= slot_allow;
    end
  end

  // Slots given to the sources counted in the replay bound
  logic higher;
  logic port_wait;
  logic port_granted;
  logic sq_wait;
  logic [CountW-1:0] port_lost_q;
  logic [CountW-1:0] sq_lost_q;
  logic [CountW-1:0] wake_lost_q;

  assign higher = grant_fill || grant_wake || grant_probe || (grant_wb && wb_forced_i) ||
      (write_slot && higher_write_q);
  assign port_granted = grant_lq || grant_wake;
  assign port_wait = lq_offer_i && !port_granted && !higher;
  assign sq_wait = sq_valid_i && !grant_sq && !higher && !(sq_pair && !(sq_ok && partner_sq_ok_i));

  // Count the slots each port loses, from the first offer to the grant of a replay. A woken load
  // that stands in for the offer keeps the count going, so the slots it loses count too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_lost_q <= '0;
      sq_lost_q   <= '0;
      wake_lost_q <= '0;
    end else begin
      if (!lq_offer_i || grant_lq) begin
        port_lost_q <= '0;
      end else if (port_wait && (port_lost_q != '1)) begin
        port_lost_q <= port_lost_q + CountW'(1);
      end
      if (!sq_valid_i || grant_sq) begin
        sq_lost_q <= '0;
      end else if (sq_wait && (sq_lost_q != '1)) begin
        sq_lost_q <= sq_lost_q + CountW'(1);
      end
      if (!wake_valid || grant_wake) begin
        wake_lost_q <= '0;
      end else if (!(grant_fill || (write_slot && higher_write_q)) && (wake_lost_q != '1)) begin
        wake_lost_q <= wake_lost_q + CountW'(1);
      end
    end
  end

  // Count the slots the LQ port loses from the first offer of a run of offers to the first cycle
  // without one. STB2 replays granted in the run are counted in the bound, so they are left out.
  logic turn_q;
  logic turn_taken;
  logic [CountW-1:0] run_lost_q;

  assign turn_taken = grant_sq && turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      run_lost_q <= '0;
    end else if (!lq_offer_i) begin
      turn_q <= 1'b0;
      run_lost_q <= '0;
    end else begin
      if (grant_lq) begin
        turn_q <= 1'b1;
      end else if (grant_sq) begin
        turn_q <= 1'b0;
      end
      if (port_wait && !grant_sq && (run_lost_q != '1)) begin
        run_lost_q <= run_lost_q + CountW'(1);
      end
    end
  end

  // Count the slots a run of STB2 offers may still lose: four for the offer that waits and four
  // more for each replay the run has granted. The spare saturates, which only tightens the check.
  localparam logic [CountW-1:0] SpareTop = CountW'((1 << CountW) - 1 - LostMax);
  logic [CountW-1:0] sq_spare_q;
  logic sq_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_spare_q   <= CountW'(LostMax);
      sq_granted_q <= 1'b0;
    end else if (!sq_valid_i) begin
      sq_spare_q   <= CountW'(LostMax);
      sq_granted_q <= 1'b0;
    end else if (grant_sq) begin
      sq_spare_q   <= (sq_spare_q > SpareTop) ? '1 : sq_spare_q + CountW'(LostMax);
      sq_granted_q <= 1'b1;
    end else if (sq_wait && (sq_spare_q != '0)) begin
      sq_spare_q <= sq_spare_q - CountW'(1);
    end
  end

  // Follow the grants of LQ replays that were not yet aged
  logic [1:0] plain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_q <= '0;
    end else begin
      plain_q <= {plain_q[0], grant_lq && !u_arb.lq_aged};
    end
  end

  // Mark an LQ grant in the cycle before
  logic last_grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= 1'b0;
    end else begin
      last_grant_q <= grant_lq;
    end
  end

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Issue only into a promised slot
  assume property (@(posedge clk_i) !e1_valid_i || allow_q);

  // Properties
`ifdef FORMAL
  // Lose at most four slots of the bank on each replay port
  p_lq_replay_lost :
  assert property (@(posedge clk_i) !rst_ni || (port_lost_q <= CountW'(LostMax)));
  p_sq_replay_lost :
  assert property (@(posedge clk_i) !rst_ni || (sq_lost_q <= CountW'(LostMax)));
  p_wake_lost :
  assert property (@(posedge clk_i) !rst_ni || (wake_lost_q <= CountW'(LostMax)));

  // Lose at most four slots in a run of LQ offers, however many replays it grants
  p_lq_run_lost :
  assert property (@(posedge clk_i) !rst_ni || (run_lost_q <= CountW'(LostMax)));

  // Lose at most four slots for each offer in a run of STB2 offers
  p_sq_run_lost :
  assert property (@(posedge clk_i) !rst_ni || !(sq_wait && (sq_spare_q == '0)));

`ifndef SKIP_HELPERS
  // Helpers for the induction: the counts against the aging and the issue promise
  h_start :
  assert property (@(posedge clk_i) !rst_ni || u_arb.running_q || ((port_lost_q == '0) &&
      (sq_lost_q == '0) && (wake_lost_q == '0) && (u_arb.lq_age_q == '0) &&
      (u_arb.sq_age_q == '0) && u_arb.withhold_q && !allow_q && !write_slot));
  h_allow :
  assert property (@(posedge clk_i) !rst_ni || (allow_q == u_arb.allow_q));
  h_pairs :
  assert property (@(posedge clk_i) !rst_ni || (!(fill_read_q && wb_read_q) &&
      !(fill_read_q && fill_write_q) && (!higher_write_q || write_slot) && (!write_slot || !allow_q)));
  h_lq_age :
  assert property (@(posedge clk_i) !rst_ni || ((u_arb.lq_age_q == '0) || u_arb.withhold_q ||
      plain_q[0]) && ((u_arb.lq_age_q < 2'd2) || !allow_q || plain_q[1]) &&
      (32'(u_arb.lq_age_q) >= ((port_lost_q > CountW'(3)) ? 32'd3 : 32'(port_lost_q))));
  h_run :
  assert property (@(posedge clk_i) !rst_ni || ((u_arb.lq_age_q != '0) || ((run_lost_q == '0) &&
      !turn_q && !plain_q[0])) && ((u_arb.lq_age_q == 2'd3) ||
      (32'(run_lost_q) <= 32'(u_arb.lq_age_q))));
  h_run_budget :
  assert property (@(posedge clk_i) !rst_ni || (u_arb.lq_age_q == '0) || ((32'(run_lost_q) +
      32'(u_arb.sq_turn_q && !turn_q) + 32'(!u_arb.withhold_q) + 32'(allow_q)) <= 32'd3));
  h_sq_age :
  assert property (@(posedge clk_i) !rst_ni || ((u_arb.sq_age_q == '0) || u_arb.withhold_q) &&
      ((u_arb.sq_age_q < 2'd2) || !allow_q) &&
      (32'(u_arb.sq_age_q) >= ((sq_lost_q > CountW'(3)) ? 32'd3 : 32'(sq_lost_q))));

  // Helpers: once aged, a port loses a slot only to the aged replay of the other source in turn
  h_lq_turn :
  assert property (@(posedge clk_i) !rst_ni || (u_arb.lq_age_q < 2'd2) ||
      (port_lost_q <= (u_arb.sq_turn_q ? CountW'(2) : CountW'(3))));
  h_sq_turn :
  assert property (@(posedge clk_i) !rst_ni || (u_arb.sq_age_q < 2'd2) ||
      (sq_lost_q <= (u_arb.sq_turn_q ? CountW'(3) : CountW'(2))));
  h_wake :
  assert property (@(posedge clk_i) !rst_ni || ((wake_lost_q <= CountW'(2)) &&
      (32'(u_arb.lq_age_q) >= 32'(wake_lost_q))));
  h_run_lost :
  assert property (@(posedge clk_i) !rst_ni || (run_lost_q <= CountW'(2)));
  h_sq_spare :
  assert property (@(posedge clk_i) !rst_ni || ((32'(sq_spare_q) + 32'(sq_lost_q)) >=
      32'(LostMax)));
`endif

`ifdef CHECK_COVER
  // Reach the largest losses
  c_lq_lost :
  cover property (@(posedge clk_i) rst_ni && (port_lost_q == CountW'(3)));
  c_sq_lost :
  cover property (@(posedge clk_i) rst_ni && (sq_lost_q == CountW'(3)));
  c_wake_lost :
  cover property (@(posedge clk_i) rst_ni && (wake_lost_q == CountW'(2)));
  c_run_lost :
  cover property (@(posedge clk_i) rst_ni && turn_q && (run_lost_q == CountW'(2)));

  // Grant aged replays of one run back to back past a waiting reroute, and hand the aged STB2
  // replay its turn in a run
  c_back_aged :
  cover property (@(posedge clk_i) rst_ni && last_grant_q && grant_lq && u_arb.lq_aged &&
      reroute_valid_i);
  c_run_turn :
  cover property (@(posedge clk_i) rst_ni && turn_taken && last_grant_q);

  // Lose three slots on an STB2 offer that follows a grant in the same run
  c_sq_run_lost :
  cover property (@(posedge clk_i) rst_ni && sq_granted_q && (sq_lost_q == CountW'(3)));
`endif
`else
  p_lq_replay_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_lost_q <= CountW'(LostMax));
  p_sq_replay_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lost_q <= CountW'(LostMax));
  p_wake_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_lost_q <= CountW'(LostMax));
  p_lq_run_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_lost_q <= CountW'(LostMax));
  p_sq_run_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sq_wait && (sq_spare_q == '0)));
`endif

endmodule
