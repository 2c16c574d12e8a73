// Drain miter of the original and the mutant

module csl_drain_miter
  import csl_pkg::*;
  import csl_drain_miter_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic              [COMMIT_STORES-1:0] store_valid_i,
    input csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    input sq_id_t                                stb2_head_i,
    input logic                                  tso_i,
    input logic                                  barrier_i,
    input logic                                  switch_arm_i,
    input logic                                  switch_track_i,
    input sq_id_t                                switch_point_i,
    input logic                                  switch_barrier_i,
    input logic                                  query_valid_i,
    input line_t                                 query_line_i,
    input logic                                  write_ready_i,
    input logic                                  write_ack_i
);

  logic started_q = 1'b0;
  drain_out_t gold_out;
  drain_out_t gate_out;
  drain_state_t gold_state;
  drain_state_t gate_state;
  logic [Entries-1:0] gold_held;
  logic [Entries-1:0] gate_held;
  logic [Entries-1:0] ring;
  logic [Entries-1:0] held_differs;
  logic outputs_equal;
  logic state_equal;
  logic ring_kept;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  csl_drain_gold u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .stb2_head_i     (stb2_head_i),
      .tso_i           (tso_i),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm_i),
      .switch_track_i  (switch_track_i),
      .switch_point_i  (switch_point_i),
      .switch_barrier_i(switch_barrier_i),
      .query_valid_i   (query_valid_i),
      .query_line_i    (query_line_i),
      .write_ready_i   (write_ready_i),
      .write_ack_i     (write_ack_i),
      .out_o           (gold_out),
      .state_o         (gold_state),
      .held_o          (gold_held)
  );

  csl_drain_gate u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .stb2_head_i     (stb2_head_i),
      .tso_i           (tso_i),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm_i),
      .switch_track_i  (switch_track_i),
      .switch_point_i  (switch_point_i),
      .switch_barrier_i(switch_barrier_i),
      .query_valid_i   (query_valid_i),
      .query_line_i    (query_line_i),
      .write_ready_i   (write_ready_i),
      .write_ack_i     (write_ack_i),
      .out_o           (gate_out),
      .state_o         (gate_state),
      .held_o          (gate_held)
  );

  // Entries from the head, in order, for any entry count
  for (genvar i = 0; i < Entries; i++) begin : g_ring
    assign ring[i] = CountW'((i + Entries - int'(gold_state.head)) % Entries) < gold_state.count;
  end

  assign held_differs = gold_held ^ gate_held;

  // Start both copies in reset, with the same contents in the registers that reset leaves alone
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (gold_state == gate_state);
      assume (gold_held == gate_held);
    end
  end

  // Prove the outputs equal with the invariants that make the proof inductive:
  // every register but the held bits equal, the held bits equal on valid
  // entries, and the valid entries a ring from the head, so the head is valid
  // at every write. Every entry index must name an entry, because an index
  // past the last entry reads an undefined value in each copy.
  assign outputs_equal = gold_out == gate_out;
  assign state_equal = (gold_state == gate_state) && ((held_differs & gold_state.valid) == '0);
  assign ring_kept = (gold_state.count <= CountW'(Entries)) &&
      (gold_state.head < index_t'(Entries)) && (gold_state.recent_index < index_t'(Entries)) &&
      (gold_state.tail == index_t'((int'(gold_state.head) + int'(gold_state.count)) % Entries)) &&
      (gold_state.valid == ring);

  always_comb begin
    assert (outputs_equal && state_equal && ring_kept);
  end

endmodule
