// LQ probe search with its registers brought out

module csl_lq_snoop_probe
  import csl_pkg::*;
  import csl_lq_pkg::*;
  import csl_lq_snoop_miter_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             probe_valid_i,
    input  line_t                                            probe_line_i,
    input  logic                                             tso_i,
    input  logic                                             hold_valid_i,
    input  lq_id_t                                           hold_lq_id_i,
    input  logic                                             dispatch_fire_i,
    input  csl_dispatch_t                                    dispatch_i,
    input  logic          [DISPATCH_WIDTH-1:0]               slot_alloc_i,
    input  lq_id_t        [DISPATCH_WIDTH-1:0]               slot_id_i,
    input  lq_result_t    [        SLICES-1:0]               result_i,
    input  logic          [        SLICES-1:0][ Entries-1:0] result_select_i,
    input  csl_e3_t       [        SLICES-1:0]               e3_i,
    input  logic          [       Entries-1:0]               from_head_i,
    input  logic          [       Entries-1:0]               valid_i,
    input  lq_id_t        [       Entries-1:0]               id_i,
    input  logic          [       Entries-1:0]               halted_i,
    input  logic          [       Entries-1:0]               faulted_i,
    input  logic          [       Entries-1:0][LQ_PARTS-1:0] done_i,
    input  logic          [       Entries-1:0][LQ_PARTS-1:0] performed_i,
    input  granule_t      [       Entries-1:0][LQ_PARTS-1:0] granule_i,
    input  logic          [       Entries-1:0]               flushed_i,
    input  logic          [       Entries-1:0]               retire_i,
    output logic          [       Entries-1:0]               squash_o,
    output snoop_state_t                                     state_o,
    output logic          [       Entries-1:0]               tso_o,
    output logic          [       Entries-1:0]               strict_o
);

  csl_lq_snoop #(
      .Cfg(MiterCfg)
  ) u_snoop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .probe_valid_i  (probe_valid_i),
      .probe_line_i   (probe_line_i),
      .tso_i          (tso_i),
      .hold_valid_i   (hold_valid_i),
      .hold_lq_id_i   (hold_lq_id_i),
      .dispatch_fire_i(dispatch_fire_i),
      .dispatch_i     (dispatch_i),
      .slot_alloc_i   (slot_alloc_i),
      .slot_id_i      (slot_id_i),
      .result_i       (result_i),
      .result_select_i(result_select_i),
      .e3_i           (e3_i),
      .from_head_i    (from_head_i),
      .valid_i        (valid_i),
      .id_i           (id_i),
      .halted_i       (halted_i),
      .faulted_i      (faulted_i),
      .done_i         (done_i),
      .performed_i    (performed_i),
      .granule_i      (granule_i),
      .flushed_i      (flushed_i),
      .retire_i       (retire_i),
      .squash_o       (squash_o)
  );

  assign state_o.load = u_snoop.load_q;
  assign state_o.known = u_snoop.known_q;
  assign state_o.search = u_snoop.search_q;
  assign state_o.hit = u_snoop.hit_q;
  assign state_o.older_any = u_snoop.older_any_q;
  assign state_o.older_line = u_snoop.older_line_q;
  assign state_o.hold = u_snoop.hold_q;
  assign tso_o = u_snoop.tso_q;
  assign strict_o = u_snoop.strict_q;

endmodule
