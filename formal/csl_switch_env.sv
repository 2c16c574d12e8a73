// Mode switch environment

module csl_switch_env
  import csl_pkg::*;
#(
    parameter bit ResetTso = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Free MODE write and its TSO bit
    input logic write_i,
    input logic write_tso_i,

    // STB2 pointers and flush
    input logic   flush_valid_i,
    input sq_id_t flush_sq_id_i,
    input sq_id_t head_i,
    input sq_id_t tail_i,

    // Drain side
    output logic   tso_o,
    output logic   arm_o,
    output logic   track_o,
    output sq_id_t point_o,
    output logic   barrier_o,
    input  logic   acked_i,
    output logic   busy_o
);

  typedef enum logic [1:0] {
    STEP_IDLE   = 2'd0,
    STEP_POINT  = 2'd1,
    STEP_STORES = 2'd2,
    STEP_ACKS   = 2'd3
  } step_e;

  step_e  step_q;
  step_e  step_d;
  sq_id_t point_q;
  sq_id_t point_d;
  logic   force_q;
  logic   force_d;
  logic   request_q;
  logic   strong_q;
  logic   strong_d;
  logic   apply_q;

  // Step the switch as the Design page states it. A write restarts it.
  always_comb begin
    step_d = step_q;
    point_d = point_q;
    force_d = force_q;
    strong_d = strong_q;
    barrier_o = 1'b0;

    unique case (step_q)
      STEP_POINT: begin
        point_d = flush_valid_i ? flush_sq_id_i : tail_i;
        step_d  = STEP_STORES;
      end
      STEP_STORES: begin
        if (flush_valid_i && sq_entry_older(flush_sq_id_i, point_q)) begin
          point_d = flush_sq_id_i;
        end
        if (!sq_entry_older(head_i, point_q)) begin
          barrier_o = 1'b1;
          step_d = STEP_ACKS;
        end
      end
      STEP_ACKS: begin
        if (acked_i) begin
          force_d = request_q;
          step_d  = STEP_IDLE;
        end
      end
      default: ;
    endcase

    if (write_i) begin
      strong_d = ((step_q == STEP_IDLE) ? force_q : strong_q) | write_tso_i;
      step_d   = STEP_POINT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      point_q <= '0;
      force_q <= ResetTso;
      request_q <= ResetTso;
      strong_q <= ResetTso;
      apply_q <= ResetTso;
    end else begin
      step_q   <= step_d;
      point_q  <= point_d;
      force_q  <= force_d;
      strong_q <= strong_d;
      apply_q  <= (step_d == STEP_IDLE) ? force_d : strong_d;
      if (write_i) begin
        request_q <= write_tso_i;
      end
    end
  end

  assign tso_o   = apply_q;
  assign arm_o   = step_q == STEP_POINT;
  assign track_o = step_q == STEP_STORES;
  assign point_o = point_q;
  assign busy_o  = step_q != STEP_IDLE;

endmodule
