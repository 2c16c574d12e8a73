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
    input logic partner_probe_ok_i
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
      .fill_ok_o         (fill_ok),
      .probe_ok_o        (probe_ok)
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
  assign sq_wait = sq_valid_i && !grant_sq && !higher;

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

  // Mark an offer that follows the grant of the one before without an idle cycle
  logic back_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= 1'b0;
    end else if (grant_lq) begin
      back_q <= 1'b1;
    end else if (!lq_offer_i) begin
      back_q <= 1'b0;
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
  assert property (@(posedge clk_i) !rst_ni || ((u_arb.lq_age_q == '0) || u_arb.withhold_q) &&
      ((u_arb.lq_age_q < 2'd2) || !allow_q) &&
      (32'(u_arb.lq_age_q) >= ((port_lost_q > CountW'(3)) ? 32'd3 : 32'(port_lost_q))));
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
`endif

`ifdef CHECK_COVER
  // Reach the largest losses, and a full loss on an offer right behind a grant
  c_lq_lost :
  cover property (@(posedge clk_i) rst_ni && (port_lost_q == CountW'(3)));
  c_sq_lost :
  cover property (@(posedge clk_i) rst_ni && (sq_lost_q == CountW'(3)));
  c_wake_lost :
  cover property (@(posedge clk_i) rst_ni && (wake_lost_q == CountW'(2)));
  c_back_lost :
  cover property (@(posedge clk_i) rst_ni && back_q && lq_offer_i && (port_lost_q == CountW'(3)));
`endif
`else
  p_lq_replay_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_lost_q <= CountW'(LostMax));
  p_sq_replay_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lost_q <= CountW'(LostMax));
  p_wake_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_lost_q <= CountW'(LostMax));
`endif

endmodule
