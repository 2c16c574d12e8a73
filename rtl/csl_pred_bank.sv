// Cassiar-LSU skewed predictor of one bank bit

module csl_pred_bank
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 1024,
    parameter int unsigned ReadPorts = DISPATCH_WIDTH,
    parameter int unsigned TrainPorts = COMMIT_LOADS + COMMIT_STORES,
    localparam int unsigned IndexW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction reads
    input  logic [ReadPorts-1:0][IndexW-1:0] read_key_i,
    input  logic [ReadPorts-1:0][IndexW-1:0] read_history_i,
    output logic [ReadPorts-1:0][       2:0] read_vote_o,

    // Retire updates, in retire order
    input logic [TrainPorts-1:0]             train_valid_i,
    input logic [TrainPorts-1:0][IndexW-1:0] train_key_i,
    input logic [TrainPorts-1:0][IndexW-1:0] train_history_i,
    input logic [TrainPorts-1:0][       2:0] train_vote_i,
    input logic [TrainPorts-1:0]             train_outcome_i
);

  localparam int unsigned Tables = 3;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [1:0] counter_t;

  // Index each table with its own skew of key and history
  function automatic index_t table_index(int unsigned table_id, index_t key, index_t history);
    index_t reversed;
    for (int b = 0; b < IndexW; b++) begin
      reversed[b] = history[IndexW-1-b];
    end
    unique case (table_id)
      0: return key;
      1: return key ^ history;
      default: return {key[IndexW-2:0], key[IndexW-1]} ^ reversed;
    endcase
  endfunction

  function automatic logic majority(logic [2:0] vote);
    return (vote[0] & vote[1]) | (vote[0] & vote[2]) | (vote[1] & vote[2]);
  endfunction

  // Counter tables, ReadPorts read ports and TrainPorts update ports each
  counter_t [Tables-1:0][Entries-1:0] counter_q;

  logic [TrainPorts-1:0][Tables-1:0] update;
  index_t [TrainPorts-1:0][Tables-1:0] index;
  counter_t [TrainPorts-1:0][Tables-1:0] stepped;

  // Read the three votes of every port
  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    for (genvar t = 0; t < Tables; t++) begin : g_table
      assign read_vote_o[port][t] = counter_q[t][table_index(
          t, read_key_i[port], read_history_i[port]
      )][1];
    end
  end

  // Move the counters toward the outcome where the vote allows
  for (genvar port = 0; port < TrainPorts; port++) begin : g_update
    logic correct;

    assign correct = (majority(train_vote_i[port]) == train_outcome_i[port]);

    for (genvar t = 0; t < Tables; t++) begin : g_table
      counter_t current;

      assign index[port][t] = table_index(t, train_key_i[port], train_history_i[port]);
      assign update[port][t] = train_valid_i[port] &&
          (!correct || (train_vote_i[port][t] == train_outcome_i[port]));
      assign current = counter_q[t][index[port][t]];

      always_comb begin
        stepped[port][t] = current;
        if (train_outcome_i[port] && (current != 2'd3)) begin
          stepped[port][t] = current + 2'd1;
        end else if (!train_outcome_i[port] && (current != 2'd0)) begin
          stepped[port][t] = current - 2'd1;
        end
      end
    end
  end

  // Write the counters, the last port winning, from a weak 0 at reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Tables; t++) begin
        for (int e = 0; e < Entries; e++) begin
          counter_q[t][e] <= 2'd1;
        end
      end
    end else begin
      for (int port = 0; port < TrainPorts; port++) begin
        for (int t = 0; t < Tables; t++) begin
          if (update[port][t]) begin
            counter_q[t][index[port][t]] <= stepped[port][t];
          end
        end
      end
    end
  end

  // Assertions

`ifndef SYNTHESIS
  initial begin
    a_entries_power_of_two : assert ((Entries >= 4) && (Entries == (1 << IndexW)));
  end

  a_update_has_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (update != '0) |-> (train_valid_i != '0));
`endif

endmodule
