// ============================================================================
// gn_link_pair_fv_pkg.sv : narrow flit types for the credit proof
// ============================================================================

package gn_link_pair_fv_pkg;
  import gn_pkg::*;

  typedef struct packed {
    gn_link_op_e          op;
    logic                 epoch;
    logic                 stream;
    logic [LinkLanes-1:0] lane_mask;
    logic                 last;
    logic                 poison;
    logic [LinkLanes-1:0] data;
  } flit_t;

  typedef struct packed {
    flit_t flit;
    logic  valid;
  } req_t;
endpackage
