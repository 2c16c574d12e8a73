// LQ probe search miter types

package csl_lq_snoop_miter_pkg;
  import csl_pkg::*;
  import csl_lq_pkg::*;

  localparam csl_cfg_t MiterCfg = CslCfgFormal;
  localparam int unsigned Entries = MiterCfg.lq_entries;

  // Every probe search register but the mode bits
  typedef struct packed {
    logic [Entries-1:0]               load;
    logic [Entries-1:0][LQ_PARTS-1:0] known;
    logic                             search;
    logic [Entries-1:0]               hit;
    logic [Entries-1:0]               older_any;
    logic [Entries-1:0]               older_line;
    logic [Entries-1:0]               hold;
  } snoop_state_t;

endpackage
