// Cassiar-LSU store-set dependence predictor

module csl_pred_ssp
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 1024,
    localparam int unsigned IndexW = $clog2(Entries),
    localparam int unsigned Sets = (Entries >= 16) ? Entries / 8 : 2,
    localparam int unsigned SetW = $clog2(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Keys of the group offered in this cycle
    input logic [DISPATCH_WIDTH-1:0][IndexW-1:0] lookup_key_i,

    // Dispatch group of the cycle before, one lookup a slot
    input  logic                        dispatch_valid_i,
    input  logic   [DISPATCH_WIDTH-1:0] slot_load_i,
    input  logic   [DISPATCH_WIDTH-1:0] slot_store_i,
    input  sq_id_t [DISPATCH_WIDTH-1:0] slot_sq_id_i,
    output logic   [DISPATCH_WIDTH-1:0] wait_valid_o,
    output sq_id_t [DISPATCH_WIDTH-1:0] wait_sq_id_o,

    // Stores leaving the window of last fetched stores
    input logic   [COMMIT_STORES-1:0] commit_valid_i,
    input sq_id_t [COMMIT_STORES-1:0] commit_sq_id_i,
    input logic                       flush_valid_i,
    input sq_id_t                     flush_sq_id_i,

    // Violations of committed stores, in commit order
    input logic [COMMIT_STORES-1:0]             train_valid_i,
    input logic [COMMIT_STORES-1:0][IndexW-1:0] train_load_key_i,
    input logic [COMMIT_STORES-1:0][IndexW-1:0] train_store_key_i
);

  typedef logic [SetW-1:0] set_t;

  typedef struct packed {
    logic valid;
    set_t set;
  } ssit_t;

  typedef struct packed {
    logic   valid;
    sq_id_t sq_id;
  } lfst_t;

  localparam int unsigned TrainWrites = 2 * COMMIT_STORES;

  // Store-set id table, DISPATCH_WIDTH + TrainWrites read ports, TrainWrites write ports
  ssit_t [Entries-1:0] ssit;

  // Last fetched store table, DISPATCH_WIDTH read and write ports, clears by compare
  lfst_t [Sets-1:0] lfst;
  lfst_t [Sets-1:0] lfst_d;

  ssit_t [DISPATCH_WIDTH-1:0] slot_ssit;
  ssit_t [DISPATCH_WIDTH-1:0] slot_ssit_q;
  logic [TrainWrites-1:0] write_valid;
  logic [TrainWrites-1:0][IndexW-1:0] write_key;
  ssit_t [TrainWrites-1:0] write_value;

  // Read the sets in the dispatch cycle and the LFST in the next one. The
  // set table is trained a cycle earlier than the LFST to match, so both
  // reads see the tables as they stood at the start of the dispatch cycle.
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_lookup
    assign slot_ssit[k] = ssit[lookup_key_i[k]];
  end

  always_ff @(posedge clk_i) begin
    slot_ssit_q <= slot_ssit;
  end

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_slot
    // Wait for the youngest older store of the set, in the group first
    always_comb begin
      wait_valid_o[k] = 1'b0;
      wait_sq_id_o[k] = '0;
      if (slot_load_i[k] && slot_ssit_q[k].valid) begin
        wait_valid_o[k] = lfst[slot_ssit_q[k].set].valid;
        wait_sq_id_o[k] = lfst[slot_ssit_q[k].set].sq_id;
        for (int j = 0; j < k; j++) begin
          if (slot_store_i[j] && slot_ssit_q[j].valid &&
              (slot_ssit_q[j].set == slot_ssit_q[k].set)) begin
            wait_valid_o[k] = 1'b1;
            wait_sq_id_o[k] = slot_sq_id_i[j];
          end
        end
      end
      if (!wait_valid_o[k]) begin
        wait_sq_id_o[k] = '0;
      end
    end
  end

  // Merge the sets of a violating load and store
  for (genvar port = 0; port < COMMIT_STORES; port++) begin : g_train
    ssit_t load_entry;
    ssit_t store_entry;
    ssit_t merged;

    assign load_entry  = ssit[train_load_key_i[port]];
    assign store_entry = ssit[train_store_key_i[port]];

    always_comb begin
      merged.valid = 1'b1;
      if (load_entry.valid && store_entry.valid) begin
        merged.set = (load_entry.set < store_entry.set) ? load_entry.set : store_entry.set;
      end else if (load_entry.valid) begin
        merged.set = load_entry.set;
      end else if (store_entry.valid) begin
        merged.set = store_entry.set;
      end else begin
        merged.set = train_store_key_i[port][SetW-1:0];
      end
    end

    assign write_valid[2*port] = train_valid_i[port];
    assign write_key[2*port] = train_load_key_i[port];
    assign write_value[2*port] = merged;
    assign write_valid[2*port+1] = train_valid_i[port];
    assign write_key[2*port+1] = train_store_key_i[port];
    assign write_value[2*port+1] = merged;
  end

  // Write the set table, the last write winning
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssit <= '0;
    end else begin
      for (int w = 0; w < TrainWrites; w++) begin
        if (write_valid[w]) begin
          ssit[write_key[w]] <= write_value[w];
        end
      end
    end
  end

  // Drop stores that commit or are flushed, then record the group's stores
  always_comb begin
    lfst_d = lfst;
    for (int e = 0; e < Sets; e++) begin
      if (flush_valid_i && !sq_entry_older(lfst[e].sq_id, flush_sq_id_i)) begin
        lfst_d[e].valid = 1'b0;
      end
      for (int c = 0; c < COMMIT_STORES; c++) begin
        if (commit_valid_i[c] && (commit_sq_id_i[c] == lfst[e].sq_id)) begin
          lfst_d[e].valid = 1'b0;
        end
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_valid_i && slot_store_i[k] && slot_ssit_q[k].valid) begin
        lfst_d[slot_ssit_q[k].set] = '{valid: 1'b1, sq_id: slot_sq_id_i[k]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst <= '0;
    end else begin
      lfst <= lfst_d;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  initial begin
    a_entries_power_of_two : assert ((Entries >= 4) && (Entries == (1 << IndexW)));
  end

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dispatch_valid_i && flush_valid_i));

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_slot_check
    a_wait_for_loads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid_o[k] |-> slot_load_i[k]);

    a_one_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(slot_load_i[k] && slot_store_i[k]));
  end
`endif

endmodule
