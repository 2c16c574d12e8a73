// Drain miter types

package csl_drain_miter_pkg;
  import csl_pkg::*;

  localparam csl_cfg_t MiterCfg = CslCfgFormal;
  localparam int unsigned Entries = MiterCfg.drain_entries;
  localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned IdleW = $clog2(MiterCfg.drain_timeout + 1);
  localparam int unsigned OutstandingW = 8;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  // Every drain register but the held bits
  typedef struct packed {
    logic [Entries-1:0]                      valid;
    logic [Entries-1:0]                      closed;
    logic [Entries-1:0]                      barrier;
    line_t [Entries-1:0]                     line;
    logic [Entries-1:0][LINE_BYTES-1:0]      mask;
    logic [Entries-1:0][LINE_BYTES-1:0][7:0] data;
    index_t                                  head;
    index_t                                  tail;
    count_t                                  count;
    logic                                    active;
    logic                                    lock;
    logic [IdleW-1:0]                        idle;
    logic [OutstandingW-1:0]                 outstanding;
    logic [OutstandingW-1:0]                 held_writes;
    logic                                    recent_valid;
    index_t                                  recent_index;
    sq_id_t                                  recent_sq_id;
  } drain_state_t;

  // Drain outputs
  typedef struct packed {
    logic        store_ready;
    logic        switch_acked;
    logic        query_hit;
    logic        write_valid;
    csl_l2_req_t write;
    logic        acked;
  } drain_out_t;

endpackage
