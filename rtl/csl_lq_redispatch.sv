// Cassiar-LSU load queue redispatch request

module csl_lq_redispatch
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic            [ Entries-1:0] cause_i,
    input  csl_redispatch_t [ Entries-1:0] info_i,
    input  logic            [LQ_IDX_W-1:0] head_i,
    input  logic            [         2:0] commit_loads_i,
    input  logic            [ Entries-1:0] flushed_i,
    input  logic                           flush_valid_i,
    input  lq_id_t                         flush_lq_id_i,
    output logic                           valid_o,
    input  logic                           ready_i,
    output csl_redispatch_t                redispatch_o,
    output logic                           take_o,
    output logic            [ Entries-1:0] take_grant_o,
    output lq_id_t                         take_id_o
);

  logic                                            any_cause;
  logic            [     Entries-1:0]              grant;
  logic            [     Entries-1:0]              head_onehot;
  logic            [COMMIT_LOADS-1:0][Entries-1:0] near;
  logic            [     Entries-1:0]              near_any;
  logic            [COMMIT_LOADS-1:0]              near_cause;
  logic                                            far_cause;
  logic            [     Entries-1:0]              far_grant;
  csl_redispatch_t                                 pick;
  logic                                            pick_flushed;
  logic                                            dropped;
  logic                                            valid_q;
  csl_redispatch_t                                 redispatch_q;

  // Mark the entries that commit_i.loads can retire in this cycle, from the
  // registered head
  always_comb begin
    head_onehot = '0;
    head_onehot[head_i] = 1'b1;
  end

  for (genvar k = 0; k < COMMIT_LOADS; k++) begin : g_near
    if (k == 0) begin : g_head
      assign near[k] = head_onehot;
    end else begin : g_rotate
      assign near[k] = {near[k-1][Entries-2:0], near[k-1][Entries-1]};
    end
    assign near_cause[k] = |(cause_i & near[k]);
  end

  always_comb begin
    near_any = '0;
    for (int k = 0; k < COMMIT_LOADS; k++) near_any = near_any | near[k];
  end

  // Pick the oldest cause beyond the entries that can retire now. The retire
  // count then only chooses among the four oldest entries, which keeps
  // commit_i.loads off the search over the whole queue.
  csl_lq_pick #(
      .Entries(Entries)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(cause_i & ~near_any),
      .head_i   (head_i),
      .valid_o  (far_cause),
      .grant_o  (far_grant)
  );

  // Never request a load that retires in this cycle
  always_comb begin
    grant = far_grant;
    any_cause = far_cause;
    for (int k = COMMIT_LOADS - 1; k >= 0; k--) begin
      if (near_cause[k] && (3'(k) >= commit_loads_i)) begin
        grant = near[k];
        any_cause = 1'b1;
      end
    end
  end

  always_comb begin
    pick = '0;
    for (int i = 0; i < Entries; i++) begin
      pick = pick | (info_i[i] & {$bits(csl_redispatch_t) {grant[i]}});
    end
  end

  // Drop the pick when the flush of this cycle removes it. The flush removes
  // every entry younger than its point, so no other cause is left either.
  assign pick_flushed = |(grant & flushed_i);

  // Load a new request once the register is free
  assign take_o = any_cause && !pick_flushed && (!valid_q || ready_i || dropped);
  assign take_grant_o = grant & {Entries{take_o}};
  assign take_id_o = pick.lq_id;

  // Drop a held request that a flush removes
  assign dropped = valid_q && flush_valid_i && !lq_entry_older(redispatch_q.lq_id, flush_lq_id_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (take_o) begin
      valid_q <= 1'b1;
    end else if (ready_i || dropped) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      redispatch_q <= pick;
    end
  end

  assign valid_o = valid_q;
  assign redispatch_o = redispatch_q;

  // Hold a request until it is accepted or removed
  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i && !dropped |=> valid_o && $stable(
      redispatch_o
  ));

  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_grant_o));

endmodule
