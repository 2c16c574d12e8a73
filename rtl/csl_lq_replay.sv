// Cassiar-LSU load queue replay picker

module csl_lq_replay
  import csl_pkg::*;
#(
    parameter csl_cfg_t    Cfg  = CslCfgDefault,
    parameter int unsigned Bank = 0
) (
    // The assertions sample the clock and reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      LQ_IDX_W-1:0]                   head_i,
    input  logic [Cfg.lq_entries-1:0][1:0]              ready_i,
    input  logic [Cfg.lq_entries-1:0][1:0]              woken_i,
    input  logic [Cfg.lq_entries-1:0][1:0][SLICE_W-1:0] bank_i,
    input  logic [Cfg.lq_entries-1:0]                   return_i,
    output logic                                        valid_o,
    output logic [Cfg.lq_entries-1:0]                   grant_o,
    output logic                                        part_o,
    output logic                                        return_o,
    output logic                                        wake_o
);

  localparam int unsigned Entries = Cfg.lq_entries;

  logic [Entries-1:0] woken_request;
  logic [Entries-1:0] other_request;
  logic [Entries-1:0] request;
  logic [Entries-1:0] woken_part1;
  logic [Entries-1:0] other_part1;
  logic [Entries-1:0] other_return;

  // Sort requests of this bank
  for (genvar i = 0; i < Entries; i++) begin : g_request
    logic part0;
    logic part1;
    logic ret;

    assign part0 = ready_i[i][0] && (bank_i[i][0] == SLICE_W'(Bank));
    assign part1 = ready_i[i][1] && (bank_i[i][1] == SLICE_W'(Bank));
    assign ret = return_i[i] && (bank_i[i][0] == SLICE_W'(Bank));

    assign woken_request[i] = (part0 && woken_i[i][0]) || (part1 && woken_i[i][1]);
    assign other_request[i] = (part0 && !woken_i[i][0]) || (part1 && !woken_i[i][1]) || ret;
    assign woken_part1[i] = !(part0 && woken_i[i][0]);
    assign other_part1[i] = !(part0 && !woken_i[i][0]) && part1 && !woken_i[i][1];
    assign other_return[i] = !(part0 && !woken_i[i][0]) && !(part1 && !woken_i[i][1]);
  end

  // Serve loads woken by a fill ahead of the rest
  assign wake_o  = |woken_request;
  assign request = wake_o ? woken_request : other_request;

  csl_lq_pick #(
      .Entries(Entries)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .head_i   (head_i),
      .valid_o  (valid_o),
      .grant_o  (grant_o)
  );

  // Choose the part of the granted entry
  assign part_o   = wake_o ? |(grant_o & woken_part1) : |(grant_o & other_part1);
  assign return_o = !wake_o && |(grant_o & other_return);

  // Assertions

`ifndef SYNTHESIS
  a_return_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_o && return_o && part_o));
  a_wake_has_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wake_o || valid_o);
`endif

endmodule
