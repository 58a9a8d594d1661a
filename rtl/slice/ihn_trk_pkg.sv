// Decision record handed from the decide stage to the tracker.
package ihn_trk_pkg;

  import ihn_pkg::*;

  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
    logic     holds_way;
    way_t     way;
  } trk_start_t;

endpackage
