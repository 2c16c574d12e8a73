// Bank slot checks for the top-level simulations

module csl_bank_slot_watch #(
    localparam int unsigned LostMax = 4,
    localparam int unsigned CountW  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests and grants of the arbiter
    input logic write_slot_i,
    input logic wb_two_slot_i,
    input logic wb_forced_i,
    input logic wake_valid_i,
    input logic lq_valid_i,
    input logic sq_valid_i,
    input logic sq_pair_i,
    input logic sq_ok_i,
    input logic partner_sq_ok_i,
    input logic grant_fill_i,
    input logic grant_wake_i,
    input logic grant_probe_i,
    input logic grant_wb_i,
    input logic grant_lq_i,
    input logic grant_sq_i
);

  logic lq_offer;
  logic higher;
  logic higher_write_q;
  logic [CountW-1:0] port_lost_q;
  logic [CountW-1:0] sq_lost_q;
  logic [CountW-1:0] wake_lost_q;
  logic turn_q;
  logic [CountW-1:0] run_lost_q;

  assign lq_offer = lq_valid_i || wake_valid_i;

  // Slots of the sources counted in the replay bound
  assign higher = grant_fill_i || grant_wake_i || grant_probe_i || (grant_wb_i && wb_forced_i) ||
      (write_slot_i && higher_write_q);

  // Count the slots each replay port loses, as the bank slot proof does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      higher_write_q <= 1'b0;
      port_lost_q <= '0;
      sq_lost_q <= '0;
      wake_lost_q <= '0;
    end else begin
      higher_write_q <= grant_fill_i || (grant_wb_i && wb_two_slot_i && wb_forced_i);
      if (!lq_offer || grant_lq_i) begin
        port_lost_q <= '0;
      end else if (!grant_wake_i && !higher && (port_lost_q != '1)) begin
        port_lost_q <= port_lost_q + CountW'(1);
      end
      if (!sq_valid_i || grant_sq_i) begin
        sq_lost_q <= '0;
      end else if (!higher && !(sq_pair_i && !(sq_ok_i && partner_sq_ok_i)) &&
          (sq_lost_q != '1)) begin
        sq_lost_q <= sq_lost_q + CountW'(1);
      end
      if (!wake_valid_i || grant_wake_i) begin
        wake_lost_q <= '0;
      end else if (!(grant_fill_i || (write_slot_i && higher_write_q)) && (wake_lost_q != '1)) begin
        wake_lost_q <= wake_lost_q + CountW'(1);
      end
    end
  end

  // Count the slots lost in a run of LQ offers, less the turn of the aged STB2 replay after each
  // LQ grant, as the bank slot proof does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      run_lost_q <= '0;
    end else if (!lq_offer) begin
      turn_q <= 1'b0;
      run_lost_q <= '0;
    end else begin
      if (grant_lq_i) begin
        turn_q <= 1'b1;
      end else if (grant_sq_i) begin
        turn_q <= 1'b0;
      end
      if (!grant_lq_i && !grant_wake_i && !higher && !(grant_sq_i && turn_q) &&
          (run_lost_q != '1)) begin
        run_lost_q <= run_lost_q + CountW'(1);
      end
    end
  end

  // Lose at most four slots on each replay port
  a_slot_lq_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_lost_q <= CountW'(LostMax))
  else $error("LQ replay port lost more than %0d slots", LostMax);
  a_slot_sq_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_lost_q <= CountW'(LostMax))
  else $error("STB2 replay port lost more than %0d slots", LostMax);
  a_slot_lq_run_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_lost_q <= CountW'(LostMax))
  else $error("LQ replay port lost more than %0d slots in a run of offers", LostMax);
  a_slot_wake_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_lost_q <= CountW'(LostMax))
  else $error("woken load lost more than %0d slots", LostMax);

endmodule

bind csl_dbank_arb csl_bank_slot_watch u_bank_slot_watch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .write_slot_i   (write_slot_i),
    .wb_two_slot_i  (wb_two_slot_i),
    .wb_forced_i    (wb_forced_i),
    .wake_valid_i   (wake_valid_i),
    .lq_valid_i     (lq_valid_i),
    .sq_valid_i     (sq_valid_i),
    .sq_pair_i      (sq_pair_i),
    .sq_ok_i        (sq_ok_o),
    .partner_sq_ok_i(partner_sq_ok_i),
    .grant_fill_i   (grant_fill_o),
    .grant_wake_i   (grant_wake_o),
    .grant_probe_i  (grant_probe_o),
    .grant_wb_i     (grant_wb_o),
    .grant_lq_i     (grant_lq_o),
    .grant_sq_i     (grant_sq_o)
);
