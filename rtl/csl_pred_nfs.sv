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
  counter_t [Entries-1:0] counter_q;
  counter_t [TrainPorts-1:0] next;

  // Predict no forwarding only from a saturated counter
  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign read_nfs_o[port] = (counter_q[read_key_i[port]] == Saturated);
  end

  // Clear on a forwarding store, count up otherwise
  for (genvar port = 0; port < TrainPorts; port++) begin : g_next
    counter_t current;

    assign current = counter_q[train_key_i[port]];
    assign next[port] = train_needed_i[port] ? '0 :
        (current == Saturated) ? Saturated : current + counter_t'(1);
  end

  // Write the counters, the last port winning
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int port = 0; port < TrainPorts; port++) begin
        if (train_valid_i[port]) begin
          counter_q[train_key_i[port]] <= next[port];
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  initial begin
    a_entries_power_of_two : assert ((Entries >= 2) && (Entries == (1 << IndexW)));
  end

  a_train_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(train_valid_i));
`endif

endmodule
