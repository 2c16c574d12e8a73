// Drain with its registers brought out

module csl_drain_probe
  import csl_pkg::*;
  import csl_drain_miter_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic              [COMMIT_STORES-1:0] store_valid_i,
    input  csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    input  sq_id_t                                stb2_head_i,
    input  logic                                  tso_i,
    input  logic                                  barrier_i,
    input  logic                                  switch_arm_i,
    input  logic                                  switch_track_i,
    input  sq_id_t                                switch_point_i,
    input  logic                                  switch_barrier_i,
    input  logic                                  query_valid_i,
    input  line_t                                 query_line_i,
    input  logic                                  write_ready_i,
    input  logic                                  write_ack_i,
    output drain_out_t                            out_o,
    output drain_state_t                          state_o,
    output logic              [      Entries-1:0] held_o
);

  csl_drain #(
      .Cfg(MiterCfg)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .store_ready_o   (out_o.store_ready),
      .stb2_head_i     (stb2_head_i),
      .tso_i           (tso_i),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm_i),
      .switch_track_i  (switch_track_i),
      .switch_point_i  (switch_point_i),
      .switch_barrier_i(switch_barrier_i),
      .switch_acked_o  (out_o.switch_acked),
      .query_valid_i   (query_valid_i),
      .query_line_i    (query_line_i),
      .query_hit_o     (out_o.query_hit),
      .write_valid_o   (out_o.write_valid),
      .write_ready_i   (write_ready_i),
      .write_o         (out_o.write),
      .write_ack_i     (write_ack_i),
      .acked_o         (out_o.acked)
  );

  assign state_o.valid = u_drain.valid_q;
  assign state_o.closed = u_drain.closed_q;
  assign state_o.barrier = u_drain.barrier_q;
  assign state_o.line = u_drain.line_q;
  assign state_o.mask = u_drain.mask_q;
  assign state_o.data = u_drain.data_q;
  assign state_o.head = u_drain.head_q;
  assign state_o.tail = u_drain.tail_q;
  assign state_o.count = u_drain.count_q;
  assign state_o.active = u_drain.active_q;
  assign state_o.lock = u_drain.lock_q;
  assign state_o.idle = u_drain.idle_q;
  assign state_o.outstanding = u_drain.outstanding_q;
  assign state_o.held_writes = u_drain.held_writes_q;
  assign state_o.recent_valid = u_drain.recent_valid_q;
  assign state_o.recent_index = u_drain.recent_index_q;
  assign state_o.recent_sq_id = u_drain.recent_sq_id_q;
  assign held_o = u_drain.held_q;

endmodule
