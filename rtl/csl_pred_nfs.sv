// Cassiar-LSU non-forwarding store predictor

module csl_pred_nfs
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 512,
    parameter int unsigned ReadPorts = DISPATCH_WIDTH,
    parameter int unsigned TrainPorts = COMMIT_STORES,
    localparam int unsigned IndexW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction reads
    input  logic [ReadPorts-1:0][IndexW-1:0] read_key_i,
    output logic [ReadPorts-1:0]             read_nfs_o,

    // Retire updates, in commit order
    input logic [TrainPorts-1:0]             train_valid_i,
    input logic [TrainPorts-1:0][IndexW-1:0] train_key_i,
    input logic [TrainPorts-1:0]             train_needed_i
);

  localparam int unsigned CounterW = 3;
  localparam logic [CounterW-1:0] Saturated = '1;

  typedef logic [CounterW-1:0] counter_t;

  // Counter table, ReadPorts read ports and TrainPorts update ports
  counter_t [Entries-1:0] counter;
  logic [TrainPorts-1:0][Entries-1:0] select;

  // Predict no forwarding only from a saturated counter
  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign read_nfs_o[port] = (counter[read_key_i[port]] == Saturated);
  end

  for (genvar port = 0; port < TrainPorts; port++) begin : g_select
    assign select[port] = train_valid_i[port] ? (Entries'(1) << train_key_i[port]) : '0;
  end

  // Clear on a forwarding store, count up otherwise, the last port winning
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    counter_t counter_q;
    logic hit;
    logic needed;

    always_comb begin
      hit = 1'b0;
      needed = 1'b0;
      for (int port = 0; port < TrainPorts; port++) begin
        if (select[port][e]) begin
          hit = 1'b1;
          needed = train_needed_i[port];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q <= '0;
      end else if (hit && needed) begin
        counter_q <= '0;
      end else if (hit && (counter_q != Saturated)) begin
        counter_q <= counter_q + counter_t'(1);
      end
    end

    assign counter[e] = counter_q;
  end

  // Assertions

`ifndef SYNTHESIS
  initial begin
    a_entries_power_of_two : assert ((Entries >= 2) && (Entries == (1 << IndexW)));
  end

  a_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select[0]));
`endif

endmodule
