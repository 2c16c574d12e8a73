// Top-level testbench wrapper

module csl_lsu_tb
  import csl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic              dispatch_valid_i,
    output logic              dispatch_ready_o,
    input  csl_dispatch_t     dispatch_i,
    output csl_dispatch_rsp_t dispatch_rsp_o,
    output csl_predict_t      predict_o,

    // Issue and load data, one port per slice
    input  logic           [SLICES-1:0] issue_valid_i,
    output logic           [SLICES-1:0] issue_ready_o,
    input  csl_issue_t     [SLICES-1:0] issue_i,
    output logic           [SLICES-1:0] load_data_valid_o,
    output csl_load_data_t [SLICES-1:0] load_data_o,

    // Completion, commit and recovery
    output csl_complete_t   complete_o,
    input  csl_commit_t     commit_i,
    output logic            redispatch_valid_o,
    input  logic            redispatch_ready_i,
    output csl_redispatch_t redispatch_o,
    input  logic            flush_valid_i,
    input  csl_flush_t      flush_i,

    // Translation
    input  logic         sfence_valid_i,
    output logic         sfence_ready_o,
    input  csl_sfence_t  sfence_i,
    input  csl_xlate_t   xlate_i,
    output logic         ptw_req_valid_o,
    input  logic         ptw_req_ready_i,
    output csl_ptw_req_t ptw_req_o,
    input  logic         ptw_rsp_valid_i,
    input  csl_ptw_rsp_t ptw_rsp_i,

    // L2
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output csl_l2_req_t l2_req_o,
    input  logic    l2_rsp_valid_i,
    output logic    l2_rsp_ready_o,
    input  csl_l2_rsp_t l2_rsp_i,
    output logic    probe_ack_o,
    output logic    link_active_o,
    input  logic    link_ready_i,

    // Registers
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  csl_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output csl_reg_rsp_t reg_rsp_o
);

  // Hold the design in reset until the testbench has driven a reset cycle.
  // The simulator may see a clock edge while the random start state is
  // being settled, and assertions must not judge that state.
  logic armed = 1'b0;
  logic dut_rst_n;

  always @(posedge clk_i) begin
    if (!rst_ni) armed <= 1'b1;
  end

  assign dut_rst_n = rst_ni & armed;

  csl_lsu u_dut (
      .rst_ni(dut_rst_n),
      .*
  );

endmodule
