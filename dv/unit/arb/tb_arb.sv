// Bank slot arbiter testbench

module tb_arb;

  localparam int Patience = 2;
  localparam int WakeDelay = 4;
  localparam int ReplayLostMax = 4;
  localparam int Cycles = 20000;

  logic clk;
  logic rst_n;

  logic write_slot;
  logic e1_valid;
  logic fill_valid;
  logic wake_valid;
  logic probe_valid;
  logic wb_valid;
  logic wb_two_slot;
  logic wb_forced;
  logic reroute_valid;
  logic lq_valid;
  logic sq_valid;
  logic running;
  logic slot_allow;
  logic grant_e1;
  logic grant_fill;
  logic grant_wake;
  logic grant_probe;
  logic grant_wb;
  logic grant_reroute;
  logic grant_lq;
  logic grant_sq;
  logic fill_write;
  logic probe_fill_line;
  logic probe_held;

  csl_dbank_arb #(
      .Patience (Patience),
      .WakeDelay(WakeDelay)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .write_slot_i      (write_slot),
      .e1_valid_i        (e1_valid),
      .fill_valid_i      (fill_valid),
      .wake_valid_i      (wake_valid),
      .probe_valid_i     (probe_valid),
      .wb_valid_i        (wb_valid),
      .wb_two_slot_i     (wb_two_slot),
      .wb_forced_i       (wb_forced),
      .reroute_valid_i   (reroute_valid),
      .lq_valid_i        (lq_valid),
      .sq_valid_i        (sq_valid),
      .fill_write_i      (fill_write),
      .probe_fill_line_i (probe_fill_line),
      .probe_held_o      (probe_held),
      .wake_hidden_i     (1'b0),
      .fence_clear_i     (1'b0),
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
      .partner_fill_ok_i (1'b1),
      .partner_probe_ok_i(1'b1),
      .partner_sq_ok_i   (1'b1),
      .pair_hold_i       (1'b0),
      .sq_pair_i         (1'b0),
      .fill_ok_o         (),
      .probe_ok_o        (),
      .sq_ok_o           ()
  );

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
  int p_sq;

  // Source state kept by the testbench
  bit lq_pending;
  bit allowed_q;
  bit allowed_next;
  logic [4:0] taken;
  logic probe_taken;
  string history[$];
  bit pair_q;
  bit fill_pair_q;
  int hold_left;
  int wake_start;
  int wake_left;
  int cycle_count;
  bit burst_waits;
  int held_probes;
  int wake_first_probe;
  bit higher_pair_q;
  int lq_lost;
  int sq_lost;
  int lq_worst;
  int run_lost;
  bit run_turn;
  int run_worst;
  int run_turns;
  int sq_run_lost;
  int sq_run_grants;
  int sq_run_worst;
  int sq_worst;
  int lq_grants;
  int sq_grants;
  int reroute_grants;
  int errors;

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    foreach (history[index]) $display("arb: history: %s", history[index]);
    $display("[%0t] arb: MISMATCH: %s", $time, message);
    $fatal(1, "arb: %s", message);
  endfunction

  // Drive the requests of a cycle. Held sources stay valid until granted.
  task automatic drive();
    e1_valid   = allowed_q && chance(p_issue);
    write_slot = pair_q;
    fill_write = pair_q && fill_pair_q;
    if (!fill_valid) fill_valid = chance(p_fill);

    // Offer the woken loads of a fill back to back from WakeDelay cycles after its write
    if (fill_write) begin
      wake_left   = chance(p_wake) ? $urandom_range(3, 1) : 0;
      wake_start  = cycle_count + WakeDelay;
      burst_waits = wake_left != 0;
    end
    wake_valid = (wake_left != 0) && (cycle_count >= wake_start);

    // A probe names the line of the last fill or another line
    if (!probe_valid) begin
      probe_valid = chance(p_probe);
      probe_fill_line = probe_valid && chance(50);
    end
    if (!wb_valid) begin
      wb_valid = chance(p_wb);
      wb_two_slot = chance(80);
    end
    wb_forced = wb_valid && chance(p_forced);
    if (!reroute_valid) reroute_valid = chance(p_reroute);
    if (!lq_pending) lq_pending = chance(p_lq);
    lq_valid = lq_pending && !wake_valid;
    if (!sq_valid) sq_valid = chance(p_sq);
  endtask

  // Check a cycle against the slot rules and the replay bound
  task automatic check();
    int grants;
    bit higher;
    grants = int'(grant_e1) + int'(grant_fill) + int'(grant_wake) + int'(grant_probe) +
        int'(grant_wb) + int'(grant_reroute) + int'(grant_lq) + int'(grant_sq);
    if (grants > 1) fail("more than one grant in a slot");
    if (write_slot && grants != 0) fail("grant in the write half of a pair");
    if (allowed_q && e1_valid && !grant_e1) fail("promised slot not given to the issued µop");
    if (grant_lq && !lq_valid) fail("LQ grant without a request");
    if (grant_sq && !sq_valid) fail("STB2 grant without a request");

    // A probe of the filled line waits through the hold and behind every woken load
    if (probe_held != (probe_valid && probe_fill_line && (fill_write || hold_left != 0)))
      fail("probe hold differs from the fill write and the hold cycles");
    if (grant_probe && probe_fill_line && (fill_write || hold_left != 0))
      fail("probe of the filled line granted during its hold");
    if (grant_probe && wake_valid) fail("probe granted ahead of a woken load");
    if (grant_probe && probe_fill_line && burst_waits)
      fail("probe of the filled line granted before its first woken load");
    if (probe_valid && probe_fill_line && wake_valid && burst_waits) wake_first_probe++;
    if (probe_held) held_probes++;
    allowed_next = slot_allow;
    history.push_back($sformatf(
                      "ws %0b e1 %0b/%0b fill %0b wake %0b probe %0b wb %0b%0b%0b rr %0b lq %0b sq %0b grant %0b",
                      write_slot,
                      allowed_q,
                      e1_valid,
                      fill_valid,
                      wake_valid,
                      probe_valid,
                      wb_valid,
                      wb_two_slot,
                      wb_forced,
                      reroute_valid,
                      lq_valid,
                      sq_valid,
                      {
                        grant_e1,
                        grant_fill,
                        grant_wake,
                        grant_probe,
                        grant_wb,
                        grant_reroute,
                        grant_lq,
                        grant_sq
                      }
                      ));
    if (history.size() > 8) void'(history.pop_front());
    taken = {grant_fill, grant_wb, grant_reroute, grant_lq, grant_sq};
    probe_taken = grant_probe;
    if (grant_wake) begin
      wake_left--;
      burst_waits = 1'b0;
    end

    // Slots that count toward n in the replay bound
    higher = grant_fill || grant_wake || grant_probe || (grant_wb && wb_forced) ||
        (write_slot && higher_pair_q);
    if (lq_valid && !grant_lq && !higher) lq_lost++;
    if (sq_valid && !grant_sq && !higher) sq_lost++;
    if (lq_lost > lq_worst) lq_worst = lq_lost;
    if (sq_lost > sq_worst) sq_worst = sq_lost;
    if (lq_lost > ReplayLostMax) fail($sformatf("LQ replay lost %0d slots", lq_lost));

    // Count a run of LQ offers as one wait, with STB2 replays in n
    if ((lq_valid || wake_valid) && !grant_lq && !higher && !grant_sq) run_lost++;
    if ((lq_valid || wake_valid) && grant_sq && run_turn) run_turns++;
    if (run_lost > run_worst) run_worst = run_lost;
    if (run_lost > ReplayLostMax)
      fail($sformatf("LQ replay port lost %0d slots in a run of offers", run_lost));
    if (sq_lost > ReplayLostMax) fail($sformatf("STB2 replay lost %0d slots", sq_lost));

    // Allow a run of STB2 offers four lost slots for each offer in it
    if (sq_valid && !grant_sq && !higher) sq_run_lost++;
    if (sq_run_grants > 0 && sq_lost > sq_run_worst) sq_run_worst = sq_lost;
    if (sq_run_lost > ReplayLostMax * (sq_run_grants + 1))
      fail($sformatf(
           "STB2 replay port lost %0d slots in a run of offers with %0d grants",
           sq_run_lost,
           sq_run_grants
           ));
  endtask

  // Update the held sources with the grants taken at the edge
  task automatic retire();
    logic took_fill;
    logic took_wb;
    logic took_reroute;
    logic took_lq;
    logic took_sq;
    {took_fill, took_wb, took_reroute, took_lq, took_sq} = taken;
    if (took_lq) begin
      lq_grants++;
      lq_lost = 0;
    end
    if (took_sq) begin
      sq_grants++;
      sq_lost = 0;
    end
    if (took_reroute) reroute_grants++;

    // End a run of LQ offers at the first cycle without one
    if (!(lq_valid || wake_valid)) begin
      run_lost = 0;
      run_turn = 1'b0;
    end else if (took_lq) begin
      run_turn = 1'b1;
    end else if (took_sq) begin
      run_turn = 1'b0;
    end

    // End a run of STB2 offers at the first cycle without one
    if (!sq_valid) begin
      sq_run_lost   = 0;
      sq_run_grants = 0;
    end else if (took_sq) begin
      sq_run_grants++;
    end

    if (took_fill) fill_valid = 1'b0;
    if (probe_taken) probe_valid = 1'b0;
    if (took_wb) wb_valid = 1'b0;
    if (took_reroute) reroute_valid = 1'b0;
    if (took_lq) lq_pending = 1'b0;
    if (took_sq) sq_valid = 1'b0;
    higher_pair_q = took_fill || (took_wb && wb_forced);
    if (fill_write) hold_left = WakeDelay;
    else if (hold_left != 0) hold_left--;
    fill_pair_q = took_fill;
    pair_q = took_fill || (took_wb && wb_two_slot);
    cycle_count++;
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
        "arb: %s: LQ grants %0d (worst %0d lost, %0d in a run, %0d STB2 turns in runs), STB2 grants %0d (worst %0d lost, %0d after a grant in its run), reroutes %0d",
        name, lq_grants, lq_worst, run_worst, run_turns, sq_grants, sq_worst, sq_run_worst,
        reroute_grants);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n = 1'b0;
    {write_slot, e1_valid, fill_valid, wake_valid, probe_valid, wb_valid, wb_two_slot, wb_forced,
     reroute_valid, lq_valid, sq_valid} = '0;
    {lq_pending, allowed_q, pair_q, higher_pair_q, fill_pair_q, burst_waits} = '0;
    {fill_write, probe_fill_line} = '0;
    {hold_left, wake_start, wake_left, cycle_count, held_probes, wake_first_probe} = '0;
    {lq_lost, sq_lost, lq_worst, sq_worst, lq_grants, sq_grants, reroute_grants} = '0;
    {run_lost, run_turn, run_worst, run_turns} = '0;
    {sq_run_lost, sq_run_grants, sq_run_worst} = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // A reroute in every slot and issue wherever allowed
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_sq} = {
      32'd100, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd100, 32'd100, 32'd100
    };
    run_phase("reroute stream", Cycles / 4);
    if (lq_grants == 0 || sq_grants == 0) fail("a replay source starved under reroutes");

    // Everything at once
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_sq} = {
      32'd90, 32'd5, 32'd60, 32'd5, 32'd40, 32'd30, 32'd60, 32'd50, 32'd30
    };
    run_phase("mixed", Cycles / 4);

    // Fills followed by probes of their lines
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_sq} = {
      32'd60, 32'd10, 32'd70, 32'd30, 32'd20, 32'd20, 32'd20, 32'd30, 32'd20
    };
    run_phase("fills and probes", Cycles / 4);
    $display(
        "arb: %0d cycles with a held probe, %0d woken loads ahead of a waiting probe of their line",
        held_probes, wake_first_probe);
    if (held_probes == 0 || wake_first_probe == 0) fail("no probe met the hold of a fill");

    // Write-buffer pressure with reroutes and replays
    {p_issue, p_fill, p_wake, p_probe, p_wb, p_forced, p_reroute, p_lq, p_sq} = {
      32'd100, 32'd2, 32'd2, 32'd2, 32'd90, 32'd70, 32'd90, 32'd80, 32'd80
    };
    run_phase("write-buffer pressure", Cycles / 4);

    if (lq_worst < 2 || sq_worst < 2) fail("the stimulus never held a replay back");
    if (run_turns == 0) fail("no aged STB2 replay took its turn inside a run of LQ offers");
    if (sq_run_worst < 2) fail("no STB2 offer behind a grant of its run was held back");
    $display("TEST PASSED");
    $finish;
  end

endmodule
