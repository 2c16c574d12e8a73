// Bank slot arbiters of a replicated pair

module tb_arb_pair;

  localparam int Patience = 2;
  localparam int WakeDelay = 4;
  localparam int PairLostMax = 5;
  localparam int Cycles = 20000;

  logic clk;
  logic rst_n;

  // Sources that both banks of the pair see
  logic fill_valid;
  logic probe_valid;
  logic sq_pair;

  // Sources and results of each bank
  logic [1:0] write_slot;
  logic [1:0] fill_write;
  logic [1:0] e1_valid;
  logic [1:0] wake_valid;
  logic [1:0] wb_valid;
  logic [1:0] wb_two_slot;
  logic [1:0] wb_forced;
  logic [1:0] reroute_valid;
  logic [1:0] lq_valid;
  logic [1:0] sq_valid;
  logic [1:0] probe_held;
  logic [1:0] slot_allow;
  logic [1:0] grant_e1;
  logic [1:0] grant_fill;
  logic [1:0] grant_wake;
  logic [1:0] grant_probe;
  logic [1:0] grant_wb;
  logic [1:0] grant_reroute;
  logic [1:0] grant_lq;
  logic [1:0] grant_sq;
  logic [1:0] fill_ok;
  logic [1:0] probe_ok;
  logic [1:0] sq_ok;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    csl_dbank_arb #(
        .Patience (Patience),
        .WakeDelay(WakeDelay)
    ) u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .write_slot_i      (write_slot[bank]),
        .e1_valid_i        (e1_valid[bank]),
        .fill_valid_i      (fill_valid),
        .wake_valid_i      (wake_valid[bank]),
        .probe_valid_i     (probe_valid),
        .wb_valid_i        (wb_valid[bank]),
        .wb_two_slot_i     (wb_two_slot[bank]),
        .wb_forced_i       (wb_forced[bank]),
        .reroute_valid_i   (reroute_valid[bank]),
        .lq_valid_i        (lq_valid[bank]),
        .sq_valid_i        (sq_valid[bank]),
        .fill_write_i      (fill_write[bank]),
        .probe_fill_line_i (1'b0),
        .probe_held_o      (probe_held[bank]),
        .wake_hidden_i     (1'b0),
        .fence_clear_i     (1'b0),
        .running_o         (),
        .slot_allow_o      (slot_allow[bank]),
        .grant_e1_o        (grant_e1[bank]),
        .grant_fill_o      (grant_fill[bank]),
        .grant_wake_o      (grant_wake[bank]),
        .grant_probe_o     (grant_probe[bank]),
        .grant_wb_o        (grant_wb[bank]),
        .grant_reroute_o   (grant_reroute[bank]),
        .grant_lq_o        (grant_lq[bank]),
        .grant_sq_o        (grant_sq[bank]),
        .partner_fill_ok_i (fill_ok[1-bank]),
        .partner_probe_ok_i(probe_ok[1-bank]),
        .partner_sq_ok_i   (sq_ok[1-bank]),
        .pair_hold_i       (fill_valid || probe_valid),
        .sq_pair_i         (sq_pair),
        .fill_ok_o         (fill_ok[bank]),
        .probe_ok_o        (probe_ok[bank]),
        .sq_ok_o           (sq_ok[bank])
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Knobs of a phase, in percent
  int p_issue;
  int p_fill;
  int p_wake;
  int p_probe;
  int p_wb;
  int p_forced;
  int p_reroute;
  int p_lq;
  int p_pair;
  int p_single;

  // Source state kept by the testbench
  bit [1:0] allowed_q;
  bit [1:0] allowed_next;
  bit [1:0] two_slot_q;
  bit [1:0] fill_slot_q;
  bit [1:0] higher_pair_q;
  bit [1:0] lq_pending;
  bit [1:0] took_wb;
  bit [1:0] took_reroute;
  bit [1:0] took_lq;
  bit [1:0] took_sq;
  bit [1:0] took_fill;
  bit [1:0] took_forced;
  bit took_probe;
  int wake_left[2];
  int pair_lost;
  int pair_worst;
  int pair_grants;
  int single_grants;
  int pair_fills;
  int pair_probes;
  string history[$];

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic void fail(string message);
    foreach (history[index]) $display("arb_pair: history: %s", history[index]);
    $display("[%0t] arb_pair: MISMATCH: %s", $time, message);
    $fatal(1, "arb_pair: %s", message);
  endfunction

  // Drive the requests of a cycle. Held sources stay valid until granted.
  task automatic drive();
    if (!fill_valid) fill_valid = chance(p_fill);
    if (!probe_valid) probe_valid = chance(p_probe);

    // Offer a pair replay on both ports at once, or replays of one bank each
    if (sq_valid == '0) begin
      sq_pair  = chance(p_pair);
      sq_valid = sq_pair ? 2'b11 : '0;
    end
    for (int bank = 0; bank < 2; bank++) begin
      write_slot[bank] = two_slot_q[bank];
      fill_write[bank] = two_slot_q[bank] && fill_slot_q[bank];
      e1_valid[bank]   = allowed_q[bank] && chance(p_issue);
      if (fill_write[bank] && chance(p_wake)) wake_left[bank] = $urandom_range(3, 1);
      wake_valid[bank] = wake_left[bank] != 0;
      if (!wb_valid[bank]) begin
        wb_valid[bank] = chance(p_wb);
        wb_two_slot[bank] = chance(80);
      end
      wb_forced[bank] = wb_valid[bank] && chance(p_forced);
      if (!reroute_valid[bank]) reroute_valid[bank] = chance(p_reroute);
      if (!lq_pending[bank]) lq_pending[bank] = chance(p_lq);
      lq_valid[bank] = lq_pending[bank] && !wake_valid[bank];
      if (!sq_pair && !sq_valid[bank]) sq_valid[bank] = chance(p_single);
    end
  endtask

  // Check a cycle against the pair rules and the bound of a pair replay
  task automatic check();
    bit higher;
    for (int bank = 0; bank < 2; bank++) begin
      if (allowed_q[bank] && e1_valid[bank] && !grant_e1[bank])
        fail($sformatf("bank %0d broke a promised slot", bank));
      if (grant_sq[bank] && !sq_valid[bank])
        fail($sformatf("bank %0d granted a replay without a request", bank));
    end
    if (grant_fill[0] != grant_fill[1]) fail("fill granted in one bank of the pair");
    if (grant_probe[0] != grant_probe[1]) fail("probe granted in one bank of the pair");
    if (sq_pair && (grant_sq[0] != grant_sq[1]))
      fail("pair replay granted in one bank of the pair");
    if (sq_pair && grant_sq[0] && !(sq_ok[0] && sq_ok[1]))
      fail("pair replay granted without both offers");

    // Slots in which either bank serves a source counted in the bound
    higher = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      higher |= grant_fill[bank] || grant_wake[bank] || grant_probe[bank] ||
          (grant_wb[bank] && wb_forced[bank]) || (write_slot[bank] && higher_pair_q[bank]);
    end
    if (sq_pair && !grant_sq[0] && !higher) pair_lost++;
    if (pair_lost > pair_worst) pair_worst = pair_lost;
    if (pair_lost > PairLostMax) fail($sformatf("pair replay lost %0d slots", pair_lost));

    history.push_back($sformatf(
                      "fill %0b probe %0b pair %0b sq %b ws %b e1 %b wake %b wb %b/%b/%b rr %b lq %b ok %b grants sq %b lq %b rr %b wb %b e1 %b",
                      fill_valid,
                      probe_valid,
                      sq_pair,
                      sq_valid,
                      write_slot,
                      e1_valid,
                      wake_valid,
                      wb_valid,
                      wb_two_slot,
                      wb_forced,
                      reroute_valid,
                      lq_valid,
                      sq_ok,
                      grant_sq,
                      grant_lq,
                      grant_reroute,
                      grant_wb,
                      grant_e1
                      ));
    if (history.size() > 10) void'(history.pop_front());
    allowed_next = slot_allow;
    took_fill = grant_fill;
    took_probe = grant_probe[0];
    took_wb = grant_wb;
    took_forced = grant_wb & wb_forced;
    took_reroute = grant_reroute;
    took_lq = grant_lq;
    took_sq = grant_sq;
    for (int bank = 0; bank < 2; bank++) begin
      two_slot_q[bank] = grant_fill[bank] || (grant_wb[bank] && wb_two_slot[bank]);
      if (grant_wake[bank]) wake_left[bank]--;
    end
  endtask

  // Update the held sources with the grants taken at the edge
  task automatic retire();
    if (sq_pair && took_sq[0]) begin
      pair_grants++;
      pair_lost = 0;
    end
    if (!sq_pair) single_grants += int'(took_sq[0]) + int'(took_sq[1]);
    if (took_fill[0]) begin
      fill_valid = 1'b0;
      pair_fills++;
    end
    if (took_probe) begin
      probe_valid = 1'b0;
      pair_probes++;
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (took_wb[bank]) wb_valid[bank] = 1'b0;
      if (took_reroute[bank]) reroute_valid[bank] = 1'b0;
      if (took_lq[bank]) lq_pending[bank] = 1'b0;
      if (took_sq[bank]) sq_valid[bank] = 1'b0;
    end
    if (sq_valid == '0) sq_pair = 1'b0;
    fill_slot_q = took_fill;
    higher_pair_q = took_fill | took_forced;
    allowed_q = allowed_next;
  endtask

  task automatic run_phase(string name, int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
      #1;
      check();
      @(posedge clk);
      #1;
      retire();
    end
    $display(
        "arb_pair: %s: %0d pair replays (worst %0d slots lost), %0d replays of one bank, %0d fills, %0d probes",
        name, pair_grants, pair_worst, single_grants, pair_fills, pair_probes);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    {fill_valid, probe_valid, sq_pair} = '0;
    {write_slot, fill_write, e1_valid, wake_valid, wb_valid, wb_two_slot, wb_forced, reroute_valid,
     lq_valid, sq_valid} = '0;
    {allowed_q, allowed_next, two_slot_q, fill_slot_q, higher_pair_q, lq_pending} = '0;
    {took_wb, took_reroute, took_lq, took_sq, took_fill, took_forced, took_probe} = '0;
    wake_left = '{0, 0};
    {pair_lost, pair_worst, pair_grants, single_grants, pair_fills, pair_probes} = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Pair replays against reroutes and issue in both banks
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_pair, p_single} = {
      32'd100, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd100, 32'd80, 32'd60, 32'd40
    };
    run_phase("reroute stream", Cycles / 4);
    if (pair_grants == 0) fail("pair replays starved under reroutes");

    // Idle write-buffer updates in both banks, which must not keep a pair replay out
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_pair, p_single} = {
      32'd30, 32'd0, 32'd0, 32'd0, 32'd100, 32'd0, 32'd20, 32'd20, 32'd70, 32'd20
    };
    run_phase("idle updates", Cycles / 4);

    // Everything at once, with fills and probes of the pair
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_pair, p_single} = {
      32'd90, 32'd5, 32'd60, 32'd5, 32'd40, 32'd30, 32'd60, 32'd50, 32'd40, 32'd30
    };
    run_phase("mixed", Cycles / 4);

    // Forced updates and aged LQ replays in both banks
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_pair, p_single} = {
      32'd100, 32'd2, 32'd30, 32'd2, 32'd90, 32'd70, 32'd90, 32'd90, 32'd60, 32'd30
    };
    run_phase("write-buffer pressure", Cycles / 4);

    if (pair_worst < 2) fail("the stimulus never held a pair replay back");
    if (single_grants == 0 || pair_fills == 0 || pair_probes == 0)
      fail("a source of the pair was never served");
    $display("TEST PASSED");
    $finish;
  end

endmodule
