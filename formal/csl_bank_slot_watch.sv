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

  localparam logic [CountW-1:0] SpareTop = CountW'((1 << CountW) - 1 - LostMax);

  logic lq_offer;
  logic higher;
  logic higher_write_q;
  logic [CountW-1:0] port_lost_q;
  logic [CountW-1:0] sq_lost_q;
  logic [CountW-1:0] wake_lost_q;
  logic [CountW-1:0] run_lost_q;
  logic sq_wait;
  logic [CountW-1:0] sq_spare_q;

  assign lq_offer = lq_valid_i || wake_valid_i;

  // Slots of the sources counted in the replay bound
  assign higher = grant_fill_i || grant_wake_i || grant_probe_i || (grant_wb_i && wb_forced_i) ||
      (write_slot_i && higher_write_q);

  assign sq_wait = sq_valid_i && !grant_sq_i && !higher &&
      !(sq_pair_i && !(sq_ok_i && partner_sq_ok_i));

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
      end else if (sq_wait && (sq_lost_q != '1)) begin
        sq_lost_q <= sq_lost_q + CountW'(1);
      end
      if (!wake_valid_i || grant_wake_i) begin
        wake_lost_q <= '0;
      end else if (!(grant_fill_i || (write_slot_i && higher_write_q)) && (wake_lost_q != '1)) begin
        wake_lost_q <= wake_lost_q + CountW'(1);
      end
    end
  end

  // Count the slots lost in a run of LQ offers, leaving out STB2 replays as the bound does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_lost_q <= '0;
    end else if (!lq_offer) begin
      run_lost_q <= '0;
    end else if (!grant_lq_i && !grant_wake_i && !higher && !grant_sq_i && (run_lost_q != '1)) begin
      run_lost_q <= run_lost_q + CountW'(1);
    end
  end

  // Allow a run of STB2 offers four lost slots for each offer in it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_spare_q <= CountW'(LostMax);
    end else if (!sq_valid_i) begin
      sq_spare_q <= CountW'(LostMax);
    end else if (grant_sq_i) begin
      sq_spare_q <= (sq_spare_q > SpareTop) ? '1 : sq_spare_q + CountW'(LostMax);
    end else if (sq_wait && (sq_spare_q != '0)) begin
      sq_spare_q <= sq_spare_q - CountW'(1);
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
  a_slot_sq_run_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sq_wait && (sq_spare_q == '0)))
  else $error("STB2 replay port lost more than %0d slots for an offer in a run", LostMax);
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
