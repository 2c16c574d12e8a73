// Cassiar-LSU load queue check follower

module csl_lq_check
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Checked load access in cycle 4, and whether it read the cache
    input logic   expect_i,
    input logic   hit_i,
    input lq_id_t lq_id_i,
    input sq_id_t sq_id_i,
    input logic   part_i,
    input logic   split_i,

    input logic   flush_valid_i,
    input lq_id_t flush_lq_id_i,

    // Check result of this slice in cycle 6
    input logic           check_rsp_valid_i,
    input csl_check_rsp_t check_rsp_i,
    input sq_id_t         visible_sq_id_i,

    // Entry views
    input logic    [Entries-1:0]               valid_i,
    input logic    [Entries-1:0]               wrap_i,
    input logic    [Entries-1:0]               halted_i,
    input logic    [Entries-1:0][LQ_PARTS-1:0] checking_i,
    input rob_id_t [Entries-1:0]               rob_id_i,

    // Next state of the checked part, and its completion in C4
    output lq_check_t          check_o,
    output logic               fast_armed_o,
    output logic               fast_valid_o,
    output csl_complete_slot_t fast_o,
    output lq_id_t             fast_lq_id_o,

    // Load whose check failed in C4, for the redispatch merge
    output logic            fail_valid_o,
    output csl_redispatch_t fail_o
);

  logic [1:0] follow_valid_q;
  logic follow_hit_q;
  logic follow_miss_q;
  lq_id_t [1:0] follow_id_q;
  sq_id_t [1:0] follow_sq_id_q;
  logic [1:0] follow_part_q;
  logic [1:0] follow_split_q;
  logic fast_armed_q;
  rob_id_t rob_id_q;
  logic [LQ_IDX_W-1:0] early_index;
  logic early_kept;
  logic early_live;
  logic [LQ_IDX_W-1:0] index;
  logic live;
  logic miss_live;
  logic failed;
  logic visible;

  // Follow the part for two cycles, dropping it on its flush
  assign early_kept = follow_valid_q[0] && !(flush_valid_i && !lq_entry_older(
      follow_id_q[0], flush_lq_id_i
  ));

  // Keep an access that read the cache apart from one that missed in the
  // second stage, so that the answer of a hit passes a single gate on its way
  // to the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_valid_q <= '0;
      follow_miss_q  <= 1'b0;
    end else begin
      follow_valid_q[0] <= expect_i && !(flush_valid_i && !lq_entry_older(lq_id_i, flush_lq_id_i));
      follow_valid_q[1] <= early_kept && follow_hit_q;
      follow_miss_q <= early_kept && !follow_hit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    follow_hit_q <= hit_i;
    follow_id_q[0] <= lq_id_i;
    follow_sq_id_q[0] <= sq_id_i;
    follow_part_q[0] <= part_i;
    follow_split_q[0] <= split_i;
    follow_id_q[1] <= follow_id_q[0];
    follow_sq_id_q[1] <= follow_sq_id_q[0];
    follow_part_q[1] <= follow_part_q[0];
    follow_split_q[1] <= follow_split_q[0];
  end

  // Decide in C3 whether a pass in C4 completes the load. The entry read then
  // stays off the path to complete_o. A whole load cannot halt, retire or
  // change its id while its only part is in its check, and the flush of C3 is
  // taken here, so the entry holds the same view in C4.
  assign early_index = follow_id_q[0][LQ_IDX_W-1:0];
  assign early_live = early_kept && follow_hit_q && valid_i[early_index] &&
      (wrap_i[early_index] == follow_id_q[0][LQ_ID_W-1]) && !halted_i[early_index] &&
      checking_i[early_index][follow_part_q[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_armed_q <= 1'b0;
    end else begin
      fast_armed_q <= early_live && !follow_split_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    rob_id_q <= rob_id_i[early_index];
  end

  assign index = follow_id_q[1][LQ_IDX_W-1:0];
  // A flush in this cycle removes the entry whatever the check does to it, so
  // it stays off this decision. The entries match the answer themselves. This
  // view comes from registers and names a failing load to the redispatch
  // merge, which keeps the answer off the 160-entry pick.
  assign live = follow_valid_q[1] && check_rsp_valid_i && valid_i[index] &&
      (wrap_i[index] == follow_id_q[1][LQ_ID_W-1]) && !halted_i[index] &&
      checking_i[index][follow_part_q[1]];

  // A part that missed the cache is granted its next replay in C4 at the
  // earliest, so the live entry alone identifies it
  assign miss_live = follow_miss_q && check_rsp_valid_i &&
      valid_i[index] && (wrap_i[index] == follow_id_q[1][LQ_ID_W-1]) && !halted_i[index];
  assign failed = !check_rsp_i.pass && !check_rsp_i.wait_store;
  assign visible = sq_older(check_rsp_i.wait_sq_id, visible_sq_id_i);

  // Turn the check result into the next state of the part
  always_comb begin
    check_o = '0;
    check_o.valid = live;
    check_o.answer = follow_valid_q[1] && check_rsp_valid_i;
    check_o.miss_fail = follow_miss_q && check_rsp_valid_i && failed;
    check_o.wrap = follow_id_q[1][LQ_ID_W-1];
    check_o.index = index;
    check_o.part = follow_part_q[1];
    check_o.tag = check_rsp_i.wait_sq_id;
    check_o.state = PART_DONE;
    if (check_rsp_i.pass) begin
      check_o.complete = !follow_split_q[1];
    end else if (check_rsp_i.wait_store) begin
      check_o.wait_store = 1'b1;
      check_o.state = visible ? PART_READY : PART_WAIT_STORE;
    end else begin
      check_o.fail = 1'b1;
    end
  end

  // Complete a passing load on the slot of its slice
  assign fast_armed_o = fast_armed_q;
  assign fast_valid_o = fast_armed_q && check_rsp_valid_i && check_rsp_i.pass;

  always_comb begin
    fast_o = '0;
    fast_o.valid = 1'b1;
    fast_o.rob_id = rob_id_q;
  end

  assign fast_lq_id_o = follow_id_q[1];

  // Name a failing load for redispatch with skip_stb1 set, whether its access
  // read the cache or missed
  assign fail_valid_o = (live || miss_live) && failed;

  always_comb begin
    fail_o = '0;
    fail_o.rob_id = rob_id_q;
    fail_o.lq_id = follow_id_q[1];
    fail_o.sq_id = follow_sq_id_q[1];
    fail_o.skip_stb1 = 1'b1;
  end

  // Assertions

`ifndef SYNTHESIS
  a_check_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      follow_valid_q[1] || follow_miss_q |-> check_rsp_valid_i &&
      (check_rsp_i.lq_id == follow_id_q[1]));

  // The decision of C3 agrees with the entry as C4 sees it
  a_armed_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      follow_valid_q[1] && !follow_split_q[1] |-> fast_armed_q == check_o.valid);

  a_armed_followed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fast_armed_q |-> follow_valid_q[1] && !follow_split_q[1]);

  a_fast_rob_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fast_armed_q || fail_valid_o |-> rob_id_q == rob_id_i[index]);

  a_fail_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_valid_o == ((check_o.valid && check_o.fail) || (miss_live && check_o.miss_fail)));

  // A part that missed is never in its check
  a_miss_not_checking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_live |-> !checking_i[index][follow_part_q[1]]);

  a_fast_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fast_valid_o == (check_o.valid && check_o.complete));
`endif

endmodule
