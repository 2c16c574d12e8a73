// Cassiar-LSU load queue age picker

module csl_lq_pick #(
    parameter int unsigned Entries = 160
) (
    // The assertions sample the clock and reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               clk_i,
    input  logic               rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [Entries-1:0] request_i,
    input  logic [Entries-1:0] from_head_i,
    output logic               valid_o,
    output logic [Entries-1:0] grant_o
);

  logic [Entries-1:0] masked;
  logic [Entries-1:0] first_masked;
  logic [Entries-1:0] first_any;

  // Mark every bit above a set bit, through a prefix OR of log depth. An
  // increment would do the same, but synthesis builds it as a carry chain
  // that takes most of the cycle at this width.
  function automatic logic [Entries-1:0] above_set(logic [Entries-1:0] bits);
    logic [Entries-1:0] span;
    span = bits;
    for (int shift = 1; shift < Entries; shift *= 2) begin
      span = span | (span << shift);
    end
    return span << 1;
  endfunction

  // Isolate the lowest set bit, at or above the head first
  assign masked = request_i & from_head_i;
  assign first_masked = masked & ~above_set(masked);
  assign first_any = request_i & ~above_set(request_i);

  assign valid_o = |request_i;
  assign grant_o = (|masked) ? first_masked : first_any;

  // Assertions

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);
  a_grant_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == |grant_o);
`endif

endmodule
