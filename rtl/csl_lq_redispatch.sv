// Cassiar-LSU load queue redispatch request

module csl_lq_redispatch
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic            [Entries-1:0] cause_i,
    input  csl_redispatch_t [Entries-1:0] info_i,
    input  logic            [ SLICES-1:0] fail_valid_i,
    input  csl_redispatch_t [ SLICES-1:0] fail_i,
    input  logic            [Entries-1:0] from_head_i,
    input  logic            [Entries-1:0] head_onehot_i,
    input  logic            [        2:0] commit_loads_i,
    input  logic                          flush_valid_i,
    input  lq_id_t                        flush_lq_id_i,
    input  logic                          last_sent_valid_i,
    input  lq_id_t                        last_sent_i,
    output logic                          valid_o,
    input  logic                          ready_i,
    output csl_redispatch_t               redispatch_o,
    output logic                          void_o,
    output logic                          take_o,
    output logic            [Entries-1:0] take_grant_o,
    output lq_id_t                        take_id_o
);

  logic                                                 any_cause;
  logic            [     Entries-1:0]                   grant;
  logic            [COMMIT_LOADS-1:0][     Entries-1:0] near;
  logic            [     Entries-1:0]                   near_any;
  logic            [COMMIT_LOADS-1:0]                   near_cause;
  logic            [COMMIT_LOADS-1:0]                   near_kept;
  logic            [COMMIT_LOADS-1:0]                   near_chosen;
  csl_redispatch_t [COMMIT_LOADS-1:0]                   near_pick;
  csl_redispatch_t                                      far_pick;
  logic            [      SLICES-1:0][COMMIT_LOADS-1:0] near_older;
  logic                                                 far_cause;
  logic            [     Entries-1:0]                   far_grant;
  csl_redispatch_t                                      pick;
  logic            [      SLICES-1:0]                   candidate;
  logic            [      SLICES-1:0]                   older_cause;
  logic            [      SLICES-1:0]                   beaten;
  logic            [      SLICES-1:0]                   win;
  logic            [      SLICES-1:0][     Entries-1:0] fail_onehot;
  logic                                                 fail_taken;
  csl_redispatch_t                                      fail_pick;
  logic            [     Entries-1:0]                   fail_grant;
  csl_redispatch_t                                      request;
  logic                                                 dropped;
  logic                                                 valid_q;
  logic                                                 took_q;
  logic                                                 flush_valid_q;
  lq_id_t                                               flush_lq_id_q;
  csl_redispatch_t                                      redispatch_q;

  // Mark the entries that commit_i.loads can retire in this cycle, from the
  // registered head
  for (genvar k = 0; k < COMMIT_LOADS; k++) begin : g_near
    if (k == 0) begin : g_head
      assign near[k] = head_onehot_i;
    end else begin : g_rotate
      assign near[k] = {near[k-1][Entries-2:0], near[k-1][Entries-1]};
    end
    assign near_cause[k] = |(cause_i & near[k]);
  end

  always_comb begin
    near_any = '0;
    for (int k = 0; k < COMMIT_LOADS; k++) begin
      near_any = near_any | near[k];
    end
  end

  // Pick the oldest cause beyond the entries that can retire now. The retire
  // count then only chooses among the four oldest entries, which keeps
  // commit_i.loads off the search over the whole queue.
  csl_lq_pick #(
      .Entries(Entries)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .request_i  (cause_i & ~near_any),
      .from_head_i(from_head_i),
      .valid_o    (far_cause),
      .grant_o    (far_grant)
  );

  // Read the far pick and each near entry before the retire count chooses
  always_comb begin
    far_pick  = '0;
    near_pick = '0;
    for (int i = 0; i < Entries; i++) begin
      far_pick = far_pick | (info_i[i] & {$bits(csl_redispatch_t) {far_grant[i]}});
      for (int k = 0; k < COMMIT_LOADS; k++) begin
        near_pick[k] = near_pick[k] | (info_i[i] & {$bits(csl_redispatch_t) {near[k][i]}});
      end
    end
  end

  // Never request a load that retires in this cycle
  always_comb begin
    near_chosen = '0;
    for (int k = 0; k < COMMIT_LOADS; k++) begin
      near_kept[k] = near_cause[k] && (3'(k) >= commit_loads_i);
    end
    for (int k = COMMIT_LOADS - 1; k >= 0; k--) begin
      if (near_kept[k]) begin
        near_chosen = '0;
        near_chosen[k] = 1'b1;
      end
    end
    any_cause = far_cause || (|near_kept);
    grant = (|near_kept) ? '0 : far_grant;
    pick = (|near_kept) ? '0 : far_pick;
    for (int k = 0; k < COMMIT_LOADS; k++) begin
      grant = grant | (near[k] & {Entries{near_chosen[k]}});
      pick  = pick | (near_pick[k] & {$bits(csl_redispatch_t) {near_chosen[k]}});
    end
  end

  // Failed checks of this cycle join after the pick. Everything but the
  // answer itself comes from registers, so the check result only passes the
  // few gates of the win and the take.
  for (genvar b = 0; b < SLICES; b++) begin : g_fail
    logic [LQ_IDX_W-1:0] index;
    logic                index_from_head;
    logic [ Entries-1:0] older;
    logic                far_older;

    assign index = fail_i[b].lq_id[LQ_IDX_W-1:0];
    assign index_from_head = |(fail_onehot[b] & from_head_i);

    // Drop a load not older than the last request, as the entries do
    assign candidate[b] = fail_valid_i[b] && !(last_sent_valid_i && !lq_entry_older(
        fail_i[b].lq_id, last_sent_i
    ));

    // Find the eligible causes older than the failing load
    for (genvar i = 0; i < Entries; i++) begin : g_older
      logic below;
      assign below = LQ_IDX_W'(i) < index;
      assign older[i] = index_from_head ? (from_head_i[i] && below) : (from_head_i[i] || below);
      assign fail_onehot[b][i] = LQ_IDX_W'(i) == index;
    end

    // Split the older causes at the entries that can retire now, so that the
    // retire count only gates a few terms at the end
    for (genvar k = 0; k < COMMIT_LOADS; k++) begin : g_near_older
      assign near_older[b][k] = |(cause_i & near[k] & older);
    end

    assign far_older = |(cause_i & ~near_any & older);

    always_comb begin
      older_cause[b] = far_older;
      for (int k = 0; k < COMMIT_LOADS; k++) begin
        older_cause[b] |= near_older[b][k] && (3'(k) >= commit_loads_i);
      end
    end

    // Lose to an older failing load, or to a lower slice with the same load
    always_comb begin
      beaten[b] = 1'b0;
      for (int c = 0; c < SLICES; c++) begin
        if (c != b && candidate[c] && (lq_entry_older(
                fail_i[c].lq_id, fail_i[b].lq_id
            ) || ((c < b) && (fail_i[c].lq_id == fail_i[b].lq_id)))) begin
          beaten[b] = 1'b1;
        end
      end
    end

    assign win[b] = candidate[b] && !older_cause[b] && !beaten[b];
  end

  assign fail_taken = |win;

  always_comb begin
    fail_pick  = '0;
    fail_grant = '0;
    for (int b = 0; b < SLICES; b++) begin
      fail_pick  = fail_pick | (fail_i[b] & {$bits(csl_redispatch_t) {win[b]}});
      fail_grant = fail_grant | (fail_onehot[b] & {Entries{win[b]}});
    end
  end

  assign request = fail_taken ? fail_pick : pick;

  // Load a new request once the register is free. The flush of this cycle is
  // left out, to keep it off the pick and the 160 take grants. A request that
  // it removes is voided in the next cycle instead, from registers, and a
  // grant to an entry that it removes has no effect.
  assign take_o = (any_cause || |candidate) && (!valid_q || void_o || ready_i || dropped);
  assign take_grant_o = (fail_taken ? fail_grant : grant) & {Entries{take_o}};
  assign take_id_o = request.lq_id;

  // Drop a held request that a flush removes
  assign dropped = valid_q && flush_valid_i && !lq_entry_older(redispatch_q.lq_id, flush_lq_id_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (take_o) begin
      valid_q <= 1'b1;
    end else if (ready_i || dropped || void_o) begin
      valid_q <= 1'b0;
    end
  end

  // Keep the flush of the take cycle for the void
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q <= 1'b0;
      flush_valid_q <= 1'b0;
    end else begin
      took_q <= take_o;
      flush_valid_q <= flush_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    flush_lq_id_q <= flush_lq_id_i;
  end

  assign void_o = took_q && flush_valid_q && !lq_entry_older(redispatch_q.lq_id, flush_lq_id_q);

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      redispatch_q <= request;
    end
  end

  assign valid_o = valid_q && !void_o;
  assign redispatch_o = redispatch_q;

  // Assertions

`ifndef SYNTHESIS
  // Hold a request until it is accepted or removed
  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i && !dropped |=> valid_o && $stable(
      redispatch_o
  ));

  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_grant_o));

  a_take_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o |-> fail_taken || any_cause);

  a_one_win :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win));

  // Never present a request that the flush of its take cycle removed
  a_void_removed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_o && flush_valid_i && !lq_entry_older(
      request.lq_id, flush_lq_id_i
  ) |=> !valid_o);

  // A failed check is named only when no eligible cause is older
  a_fail_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_taken && any_cause |-> !lq_entry_older(
      pick.lq_id, fail_pick.lq_id
  ));

  // Name only loads older than the last request until its flush
  a_older_than_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_o && last_sent_valid_i |-> lq_entry_older(
      request.lq_id, last_sent_i
  ));

  // The split at the entries that can retire now gives the search of the
  // whole queue without them
  logic [Entries-1:0] retire_now;
  csl_redispatch_t grant_info;

  always_comb begin
    retire_now = '0;
    grant_info = '0;
    for (int k = 0; k < COMMIT_LOADS; k++) begin
      if (3'(k) < commit_loads_i) retire_now = retire_now | near[k];
    end
    for (int i = 0; i < Entries; i++) begin
      grant_info = grant_info | (info_i[i] & {$bits(csl_redispatch_t) {grant[i]}});
    end
  end

  a_pick_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      grant
  ) && (any_cause == |grant) && (pick == grant_info) && ((grant & retire_now) == '0));

  // Skip a slice whose follower registers are still unknown, before its
  // first check, where four-state simulation leaves both sides unknown
  for (genvar b = 0; b < SLICES; b++) begin : g_split_check
    a_older_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        fail_i[b].lq_id
    ) |-> older_cause[b] == |(cause_i & ~retire_now & g_fail[b].older));
  end

  a_fail_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_taken |-> fail_pick.skip_stb1);
`endif

endmodule
