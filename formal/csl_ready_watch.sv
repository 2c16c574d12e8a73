// Replay readiness checks for the top-level simulations

module csl_ready_watch
  import csl_pkg::*;
  import csl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic                       valid_i,
    input logic                       halted_i,
    input part_state_e [LQ_PARTS-1:0] state_i,
    input wait_tag_t   [LQ_PARTS-1:0] tag_i,
    input logic        [LQ_PARTS-1:0] ready_i,
    input logic                       leaves_i,

    // Events that end a wait
    input logic      [SLICES-1:0] wake_valid_i,
    input csl_wake_t [SLICES-1:0] wake_i,
    input logic                   mshr_freed_i,
    input logic                   walk_done_valid_i,
    input walk_id_t               walk_done_id_i,
    input logic                   walk_done_fault_i,
    input logic                   walk_done_access_i,
    input sq_id_t                 visible_sq_id_i,

    // Replay grants of the entry
    input logic [SLICES-1:0] grant_i,
    input logic [SLICES-1:0] grant_part_i,
    input logic [SLICES-1:0] grant_return_i
);

  for (genvar p = 0; p < LQ_PARTS; p++) begin : g_part
    logic event_now;
    logic event_q;
    logic granted;
    logic held_q;

    // Find the event that the part waits for
    always_comb begin
      event_now = 1'b0;
      unique case (state_i[p])
        PART_WAIT_FILL: begin
          for (int k = 0; k < SLICES; k++) begin
            if (wake_valid_i[k] && !wake_i[k].error &&
                (wake_i[k].mshr_id == tag_i[p][MSHR_ID_W-1:0])) begin
              event_now = 1'b1;
            end
          end
        end
        PART_WAIT_MSHR: event_now = mshr_freed_i;
        PART_WAIT_WALK:
        event_now = walk_done_valid_i && !walk_done_fault_i && !walk_done_access_i &&
            (walk_done_id_i == tag_i[p][WALK_ID_W-1:0]);
        PART_WAIT_STORE: event_now = sq_older(tag_i[p], visible_sq_id_i);
        default: event_now = 1'b0;
      endcase
      event_now = event_now && valid_i && !halted_i;
    end

    always_comb begin
      granted = 1'b0;
      for (int b = 0; b < SLICES; b++) begin
        if (grant_i[b] && !grant_return_i[b] && (grant_part_i[b] == 1'(p))) begin
          granted = 1'b1;
        end
      end
    end

    // Follow the event and the ready part until its grant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_q <= 1'b0;
        held_q  <= 1'b0;
      end else begin
        event_q <= event_now && !leaves_i;
        held_q  <= (held_q || ready_i[p]) && !granted && !leaves_i;
      end
    end

    // Make a part ready in the cycle after its event
    a_ready_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) event_q |-> ready_i[p])
    else $error("LQ part %0d not ready after its event", p);

    // Keep a ready part ready until its grant
    a_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> ready_i[p])
    else $error("LQ part %0d lost its readiness before its grant", p);
  end

endmodule

bind csl_lq_entry csl_ready_watch u_ready_watch (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .valid_i           (valid_q),
    .halted_i          (halted_q),
    .state_i           (state_q),
    .tag_i             (tag_q),
    .ready_i           (ready_o),
    .leaves_i          (!valid_d || halted_d || (|result_hit)),
    .wake_valid_i      (wake_valid_i),
    .wake_i            (wake_i),
    .mshr_freed_i      (mshr_freed_i),
    .walk_done_valid_i (walk_done_valid_i),
    .walk_done_id_i    (walk_done_id_i),
    .walk_done_fault_i (walk_done_fault_i),
    .walk_done_access_i(walk_done_access_i),
    .visible_sq_id_i   (visible_sq_id_i),
    .grant_i           (grant_i),
    .grant_part_i      (grant_part_i),
    .grant_return_i    (grant_return_i)
);
