// Store drain at proof size

module csl_drain_proof
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 2
) (
    // Only switch_acked_o leaves, because held_q, which mutant 40 changes, reaches no other output
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic              [COMMIT_STORES-1:0] store_valid_i,
    input  csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    input  sq_id_t                                visible_sq_id_i,
    input  logic                                  tso_i,
    input  logic                                  barrier_i,
    input  logic                                  switch_arm_i,
    input  logic                                  switch_track_i,
    input  sq_id_t                                switch_point_i,
    input  logic                                  switch_barrier_i,
    output logic                                  switch_acked_o,
    input  logic                                  query_valid_i,
    input  line_t                                 query_line_i,
    input  logic                                  write_ready_i,
    input  logic                                  write_ack_i
);

  function automatic csl_cfg_t drain_config(int unsigned entries);
    csl_cfg_t cfg;
    cfg = CslCfgFormal;
    cfg.drain_entries = entries;
    return cfg;
  endfunction

  logic started_q = 1'b0;
  logic store_ready;
  logic query_hit;
  logic write_valid;
  csl_l2_req_t write;
  logic acked;

  // Reset both copies in the first cycle, because the proof starts them from any state
  always_ff @(posedge clk_i) started_q <= 1'b1;

  csl_drain #(
      .Cfg(drain_config(Entries))
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni && started_q),
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .store_ready_o   (store_ready),
      .stb2_head_i     (visible_sq_id_i),
      .tso_i           (tso_i),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm_i),
      .switch_track_i  (switch_track_i),
      .switch_point_i  (switch_point_i),
      .switch_barrier_i(switch_barrier_i),
      .switch_acked_o  (switch_acked_o),
      .query_valid_i   (query_valid_i),
      .query_line_i    (query_line_i),
      .query_hit_o     (query_hit),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready_i),
      .write_o         (write),
      .write_ack_i     (write_ack_i),
      .acked_o         (acked)
  );

endmodule
