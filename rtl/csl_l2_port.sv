// L2 channels, probes and link

module csl_l2_port
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // L2 request and response channels
    output logic        l2_req_valid_o,
    input  logic        l2_req_ready_i,
    output csl_l2_req_t l2_req_o,
    input  logic        l2_rsp_valid_i,
    output logic        l2_rsp_ready_o,
    input  csl_l2_rsp_t l2_rsp_i,
    output logic        probe_ack_o,

    // Link
    output logic link_active_o,
    input  logic link_ready_i,
    output logic link_up_o,

    // READ from the MSHRs, WRITE from the drain
    input  logic        read_valid_i,
    output logic        read_ready_o,
    input  csl_l2_req_t read_i,
    input  logic        write_valid_i,
    output logic        write_ready_o,
    input  csl_l2_req_t write_i,

    // AMO or SC WRITE from the atomics unit, ready when the L2 accepts it
    input  logic        amo_valid_i,
    output logic        amo_ready_o,
    input  csl_l2_req_t amo_i,
    output logic        amo_rsp_valid_o,

    // Responses to the units
    output logic        fill_valid_o,
    input  logic        fill_ready_i,
    output csl_l2_rsp_t fill_o,
    output logic        write_ack_o,
    output logic        write_error_o,

    // Probes into the banks
    output logic       [SLICES-1:0] probe_valid_o,
    output csl_probe_t [SLICES-1:0] probe_o,
    input  logic       [SLICES-1:0] probe_ready_i,
    input  logic       [SLICES-1:0] probe_done_i,

    // Bank map in force
    input  csl_bank_map_e bank_map_i,
    output line_t         probe_ack_line_o,

    // Own invalidations of the atomics unit and the hold of probe acknowledgements
    input  logic       inval_valid_i,
    output logic       inval_ready_o,
    input  csl_probe_t inval_i,
    output logic       inval_done_o,
    input  logic       ack_hold_i,
    input  line_t      ack_hold_line_i
);

  localparam int unsigned Banks = SLICES;
  localparam int unsigned BankW = SLICE_W;

  typedef enum logic [1:0] {
    PROBE_IDLE = 2'd0,
    PROBE_SEND = 2'd1,
    PROBE_WAIT = 2'd2,
    PROBE_ACK  = 2'd3
  } probe_state_e;

  // Link state
  logic link_active_q;
  logic link_up_q;
  logic link_low_seen_q;

  // Request register
  logic request_valid_q;
  csl_l2_req_t request_q;
  logic request_take;
  logic prefer_write_q;
  logic grant_write;
  logic grant_read;
  logic grant_amo;
  logic amo_held_q;

  // Response demux and probe sequencer
  logic response_live;
  logic probe_take;
  logic probe_free;
  probe_state_e probe_state_q;
  line_t probe_line_q;
  logic [ALIAS_W-1:0] probe_alias_q;
  logic [BankW-1:0] probe_bank;
  logic probe_own_q;
  logic inval_take;
  logic ack_held;

  // Raise link-active once link-ready has been seen low, so that the L2 cannot miss a short
  // reset, and send nothing before link-ready is seen high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_low_seen_q <= 1'b0;
      link_active_q <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      if (!link_ready_i) begin
        link_low_seen_q <= 1'b1;
      end
      if (link_low_seen_q) begin
        link_active_q <= 1'b1;
      end
      if (link_active_q && link_ready_i) begin
        link_up_q <= 1'b1;
      end
    end
  end

  assign link_active_o = link_active_q;
  assign link_up_o = link_up_q;

  // Take the atomics request first, and alternate between READ and WRITE when both wait.
  // The atomics unit sends only once its older stores are acknowledged, so no WRITE of an
  // older store can be passed.
  assign grant_amo = amo_valid_i && !amo_held_q;
  assign grant_write = !grant_amo && write_valid_i && (!read_valid_i || prefer_write_q);
  assign grant_read = read_valid_i && !grant_write;
  assign request_take = link_up_q && (!request_valid_q || l2_req_ready_i);
  assign read_ready_o = request_take && grant_read && !grant_amo;
  assign write_ready_o = request_take && grant_write;

  // Answer the atomics unit only when the L2 takes its request from the register
  assign amo_ready_o = request_valid_q && amo_held_q && l2_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      prefer_write_q  <= 1'b0;
      amo_held_q      <= 1'b0;
    end else begin
      if (request_take) begin
        request_valid_q <= grant_amo || grant_read || grant_write;
        amo_held_q <= grant_amo;
      end
      if (read_ready_o) begin
        prefer_write_q <= 1'b1;
      end else if (write_ready_o) begin
        prefer_write_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_take && grant_amo) begin
      request_q <= amo_i;
    end else if (read_ready_o) begin
      request_q <= read_i;
    end else if (write_ready_o) begin
      request_q <= write_i;
    end
  end

  assign l2_req_valid_o = request_valid_q;
  assign l2_req_o = request_q;

  // Route the response at the head by its kind
  assign response_live = l2_rsp_valid_i && link_up_q;
  assign ack_held = (probe_state_q == PROBE_ACK) && !probe_own_q && ack_hold_i &&
      (probe_line_q == ack_hold_line_i);
  assign probe_free = (probe_state_q == PROBE_IDLE) || ((probe_state_q == PROBE_ACK) && !ack_held);

  // Decode the payload only under valid, so an idle channel never makes ready unknown
  always_comb begin
    l2_rsp_ready_o = link_up_q;
    if (l2_rsp_valid_i) begin
      unique case (l2_rsp_i.op)
        L2_FILL:  l2_rsp_ready_o = link_up_q && fill_ready_i;
        L2_PROBE: l2_rsp_ready_o = link_up_q && probe_free;
        default:  l2_rsp_ready_o = link_up_q;
      endcase
    end
  end

  assign fill_valid_o = response_live && (l2_rsp_i.op == L2_FILL);
  assign fill_o = l2_rsp_i;
  assign write_ack_o = response_live && (l2_rsp_i.op == L2_WRITE_ACK);
  assign write_error_o = write_ack_o && l2_rsp_i.error;
  assign amo_rsp_valid_o = response_live && (l2_rsp_i.op == L2_AMO_RESP);
  assign probe_take = response_live && (l2_rsp_i.op == L2_PROBE) && probe_free;

  // Slot an own invalidation in where no PROBE is taken
  assign inval_ready_o = probe_free && !probe_take;
  assign inval_take = inval_valid_i && inval_ready_o;

  // Run one probe at a time and acknowledge it after its bank is done
  assign probe_bank = line_home_bank(Cfg, bank_map_i, probe_line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_state_q <= PROBE_IDLE;
    end else begin
      unique case (probe_state_q)
        PROBE_SEND: begin
          if (probe_ready_i[probe_bank]) begin
            probe_state_q <= PROBE_WAIT;
          end
        end
        PROBE_WAIT: begin
          if (probe_done_i[probe_bank]) begin
            probe_state_q <= PROBE_ACK;
          end
        end
        default: begin
          if (ack_held) begin
            probe_state_q <= PROBE_ACK;
          end else begin
            probe_state_q <= (probe_take || inval_take) ? PROBE_SEND : PROBE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_own_q <= 1'b0;
    end else if (probe_take || inval_take) begin
      probe_own_q <= !probe_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_take) begin
      probe_line_q  <= l2_rsp_i.line;
      probe_alias_q <= l2_rsp_i.alias_bits;
    end else if (inval_take) begin
      probe_line_q  <= inval_i.line;
      probe_alias_q <= inval_i.alias_bits;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_probe
    assign probe_valid_o[b] = (probe_state_q == PROBE_SEND) && (probe_bank == BankW'(b));
    assign probe_o[b].line = probe_line_q;
    assign probe_o[b].alias_bits = probe_alias_q;
  end

  assign probe_ack_o = (probe_state_q == PROBE_ACK) && !probe_own_q && !ack_held;
  assign probe_ack_line_o = probe_line_q;
  assign inval_done_o = (probe_state_q == PROBE_ACK) && probe_own_q;

  // Assertions
`ifndef SYNTHESIS
  logic reset_active;

  assign reset_active = !rst_ni;

  a_no_request_before_link :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o |-> link_up_q && link_active_q);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable(
      l2_req_o
  ));

  a_request_kind :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o && !amo_held_q |-> (l2_req_o.op == L2_READ) || (l2_req_o.op == L2_WRITE));

  a_amo_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    amo_valid_i && !amo_ready_o |=> amo_valid_i && $stable(
      amo_i
  ));

  a_amo_kind :
  assert property (@(posedge clk_i) disable iff (reset_active)
    amo_valid_i |-> (amo_i.op == L2_AMO) || (amo_i.op == L2_WRITE));

  a_read_kind :
  assert property (@(posedge clk_i) disable iff (reset_active)
    read_valid_i |-> read_i.op == L2_READ);

  a_write_kind :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_valid_i |-> write_i.op == L2_WRITE);

  a_write_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_valid_i && !write_ready_o |=> write_valid_i && $stable(
      write_i
  ));

  a_inval_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    inval_valid_i && !inval_ready_o |=> inval_valid_i && $stable(
      inval_i
  ));

  // Responses count only once the link is up
  a_response_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    response_live && !l2_rsp_ready_o |=> l2_rsp_valid_i && $stable(
      l2_rsp_i
  ));

  a_link_ready_held :
  assert property (@(posedge clk_i) disable iff (reset_active) link_up_q |-> link_ready_i);

  // A bank fence may move a waiting probe to the bank of its line under the new map
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (probe_valid_o & ~probe_ready_i) != '0 |=> ($stable(
      probe_valid_o
  ) || (bank_map_i != $past(
      bank_map_i
  ))) && $stable(
      probe_o
  ));

  a_probe_done_expected :
  assert property (@(posedge clk_i) disable iff (reset_active)
    probe_done_i != '0 |-> (probe_state_q == PROBE_WAIT) && (probe_done_i[probe_bank]) &&
      $onehot(
      probe_done_i
  ));

`endif

endmodule
